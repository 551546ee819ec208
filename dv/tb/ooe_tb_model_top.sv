module ooe_tb_model_top;
  import ooe_tb_pkg::*;

  ooe_tb_isa_model u_model ();

  initial begin
    string image;
    string log_name;
    longint max_ops;
    int log_file;
    commit_t c;

    if (!$value$plusargs("image=%s", image)) begin
      $display("TEST FAILED: no +image");
      $finish;
    end
    if (!$value$plusargs("commit_log=%s", log_name)) log_name = "model_commits.log";
    if (!$value$plusargs("max_ops=%d", max_ops)) max_ops = 5000000;

    u_model.load(image);
    u_model.standalone = 1;
    u_model.reset_state(RAM_BASE);
    log_file = $fopen(log_name, "w");

    while (!u_model.done && u_model.retired + u_model.traps < max_ops) begin
      c = u_model.step(0, '0);
      if (!c.trap_valid) $fdisplay(log_file, "%s", commit_line(c, u_model.last_is_sc));
    end
    $fclose(log_file);

    $display("model: %0d ops retired, %0d traps, %0d interrupts", u_model.retired,
             u_model.traps - u_model.interrupts, u_model.interrupts);
    if (!u_model.done) $display("TEST FAILED: no tohost write within %0d ops", max_ops);
    else if (tb_errors != 0) $display("TEST FAILED: %0d errors", tb_errors);
    else if (u_model.tohost_value != 1)
      $display("TEST FAILED: tohost %0d (case %0d)", u_model.tohost_value,
               u_model.tohost_value >> 1);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
