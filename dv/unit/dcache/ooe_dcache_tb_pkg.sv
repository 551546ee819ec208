// Shared helpers of the data-cache testbench.
package ooe_dcache_tb_pkg;

  localparam int LineBytes = 64;

  // Memory that was never written reads as a hash of its address.
  function automatic byte unsigned init_byte(longint unsigned address);
    longint unsigned mix;
    mix = address * 64'h9E3779B97F4A7C15;
    mix = mix ^ (mix >> 31);
    mix = mix * 64'hBF58476D1CE4E5B9;
    mix = mix ^ (mix >> 29);
    return mix[7:0];
  endfunction

  function automatic longint unsigned line_of(longint unsigned address);
    return address >> 6;
  endfunction

endpackage
