Interface specification
=======================

The engine is one module, ``ooe_core``, with one clock (``clk``) and one
synchronous active-low reset (``rst_n``). Every input is sampled and every
output changes on the rising edge of ``clk``. Outputs are driven from flops or
from a short mux of flops, except ``s_dispatch_ready``, which is computed from
the engine's own state and never from ``s_dispatch_valid`` or the op fields.

The encodings, field positions and widths named below are defined in
``rtl/include/ooe_defs.vh``. Software-visible registers are also in
``sw/include/ooe_csr.h``.

Parameters
----------

========================  =======  ===============  ==============================
parameter                 default  tested           meaning
========================  =======  ===============  ==============================
``ROB_DEPTH``             128      64, 128, 192     reorder-buffer entries, multiple of 4
``INT_IQ_DEPTH``          24       16, 24, 32       rows in each integer issue queue
``MEM_IQ_DEPTH``          20       16, 20, 32       rows in the memory issue queue
``NUM_TAGS``              16       8, 16, 32        speculation tags
``NUM_MSHRS``             8        4, 8, 16         data-cache miss registers
========================  =======  ===============  ==============================

Fixed sizes are 160 physical registers, 12 branch checkpoints, a 48-entry load
queue, a 32-entry store queue and a 32 KiB 8-way data cache with 64-byte lines.
Physical addresses are 40 bits wide.

Ports
-----

=======================  ====  ==============================  ==========================================
port                     dir   width                           meaning
=======================  ====  ==============================  ==========================================
``clk``                  in    1                               clock
``rst_n``                in    1                               synchronous reset, active low
``s_dispatch_valid``     in    4                               slot valid, a prefix (slot 0 first)
``s_dispatch_op``        in    4 x ``OOE_DOP_W`` (225)         decoded op per slot, slot 0 in the low bits
``s_dispatch_ready``     out   4                               slot accepted, a prefix
``m_redirect_valid``     out   1                               fetch redirect, one-cycle pulse
``m_redirect_pc``        out   64                              new fetch pc
``m_redirect_reason``    out   3                               ``OOE_RDR_*``
``m_branch_valid``       out   1                               resolved control op, one-cycle pulse
``m_branch_pc``          out   64                              pc of the control op
``m_branch_taken``       out   1                               taken (always 1 for jumps)
``m_branch_target``      out   64                              computed target
``m_branch_mispredict``  out   1                               next pc differed from the predicted one
``m_branch_kind``        out   2                               0 conditional, 1 JAL, 2 JALR
``m_axi_*``              --    see below                       AXI4 master, 128-bit data
``irq_external``         in    1                               machine external interrupt, level
``irq_timer``            in    1                               machine timer interrupt, level
``irq_software``         in    1                               machine software interrupt, level
``mtime``                in    64                              platform time, read by ``time``
``m_trace_*``            out   4 slots                         retire trace, see below
``sleep``                out   1                               engine clock stopped in WFI
=======================  ====  ==============================  ==========================================

Reset
-----

While ``rst_n`` is low every control flop of the engine is cleared on each
rising edge. During reset the engine drives ``s_dispatch_ready``,
``m_redirect_valid``, ``m_branch_valid``, ``m_trace_valid``, ``m_axi_arvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready`` low,
so no transfer happens on any port while the logic behind it is in reset.
These outputs are gated by ``rst_n`` itself, so they are low from the first
cycle in which ``rst_n`` is low, before any clock edge has cleared the flops
behind them. Every other control output (``sleep`` and the ready and valid
signals not named here) is defined from the first rising edge with ``rst_n``
low. Payload outputs (addresses, data, ids, trace fields, redirect and branch
fields) are defined only while their valid is high, so their flops carry no
reset.
``sleep`` is low during reset, and reset restarts the engine clock even if WFI
had stopped it, because the clock-gate enable is forced on by ``rst_n`` low
directly. One cycle of reset is enough.

The engine may accept dispatch in the first cycle after ``rst_n`` rises. It
comes out of reset in machine mode with every CSR at the reset value given in
the CSR table, an empty pipeline, an empty data cache (all lines invalid) and
no AXI transaction outstanding. The engine has no reset vector of its own. The
front end starts fetching at its own reset pc.

There is one clock domain. A reset in the middle of traffic abandons every
AXI transaction in flight, so the AXI slave must be reset with the engine, as
the AXI protocol requires. Dirty lines in the data cache are lost.

Dispatch port
-------------

Each cycle the front end presents up to four decoded ops in program order.
``s_dispatch_valid`` must be a prefix (if slot *i* is valid, every slot below
*i* is valid). The engine raises ``s_dispatch_ready[i]`` for the first *N*
slots, where *N* is the number of ops it can take this cycle, and *N* does not
depend on ``s_dispatch_valid``. Slot *i* is accepted when
``s_dispatch_valid[i] & s_dispatch_ready[i]``. The front end must present the
first op that was not accepted in slot 0 of the next cycle, followed by the
rest of the program in order.

The decoded-op fields are packed from bit 0 in the order of the table, so
``opc`` is in bits 3:0 and ``fetch_fault`` in bit 224.

==================  ======  ==========================================================
field               width   meaning
==================  ======  ==========================================================
``opc``             4       op class, ``OOE_OPC_*``
``func``            6       function within the class
``word``            1       32-bit form (ADDW, SLLW, MULW, DIVW, CLZW, ROLW, AMO*.W ...)
``src1_sel``        2       ALU first operand: 0 register, 1 pc, 2 zero
``src2_sel``        1       ALU second operand: 0 register, 1 immediate
``rs1``             5       first source register
``rs1_valid``       1       first source is read
``rs2``             5       second source register
``rs2_valid``       1       second source is read
``rd``              5       destination register
``rd_valid``        1       destination is written (the engine ignores a write to x0)
``imm``             32      immediate, sign-extended to 64 bits by the engine
``insn``            32      instruction word, used only for the trace and ``mtval``
``pc``              64      pc of the op
``npc``             64      next pc predicted by the front end
``fetch_fault``     1       instruction access fault on fetch
==================  ======  ==========================================================

The immediate is the instruction's immediate as the ISA defines it: the
already-shifted upper immediate for LUI and AUIPC, the byte offset for branches
and jumps, the offset for loads and stores, and the CSR address in
``imm[11:0]`` for CSR ops. For the CSR immediate forms the 5-bit ``zimm`` is
carried in ``rs1`` with ``rs1_valid`` clear. Shift amounts are in ``imm[5:0]``.
For RORI and the other immediate Zbb forms the front end sets ``src2_sel`` to
the immediate.

====  ==================  ===================  =============================================
opc   class               sources              notes
====  ==================  ===================  =============================================
0     ``ALU``             rs1/pc/0, rs2/imm    ``func`` from the ALU table below, LUI is ADD with zero and immediate, AUIPC is ADD with pc and immediate
1     ``BRANCH``          rs1, rs2             ``func`` is funct3, target pc + imm
2     ``JAL``             none                 rd gets pc + 4, target pc + imm
3     ``JALR``            rs1                  rd gets pc + 4, target (rs1 + imm) with bit 0 cleared
4     ``MUL``             rs1, rs2             ``func`` is funct3: 0 MUL, 1 MULH, 2 MULHSU, 3 MULHU
5     ``DIV``             rs1, rs2             ``func`` is funct3 less 4: 0 DIV, 1 DIVU, 2 REM, 3 REMU
6     ``LOAD``            rs1                  address rs1 + imm, ``func`` is funct3
7     ``STORE``           rs1, rs2             address rs1 + imm, data rs2, ``func`` is funct3
8     ``AMO``             rs1, rs2             address rs1 (LR has no rs2), ``func[4:0]`` is funct5
9     ``CSR``             rs1 or zimm          ``func`` is funct3, CSR address in ``imm[11:0]``
10    ``FENCE``           none
11    ``FENCE_I``         none
12    ``SYSTEM``          none                 ``func`` 0 ECALL, 1 EBREAK, 2 MRET, 3 WFI, any other raises illegal instruction
13    ``ILLEGAL``         none                 raises illegal instruction with ``mtval`` = ``insn``
====  ==================  ===================  =============================================

Class codes 14 and 15 are taken as ``ILLEGAL``. The ALU functions are listed
below, and codes 35 to 63 are not to be sent.

====  =========  ====  ============  ====  =========
func  function   func  function      func  function
====  =========  ====  ============  ====  =========
0     ADD        12    SH3ADD        24    MAX
1     SUB        13    ADD.UW        25    MAXU
2     SLL        14    SH1ADD.UW     26    MIN
3     SLT        15    SH2ADD.UW     27    MINU
4     SLTU       16    SH3ADD.UW     28    SEXT.B
5     XOR        17    SLLI.UW       29    SEXT.H
6     SRL        18    ANDN          30    ZEXT.H
7     SRA        19    ORN           31    ROL
8     OR         20    XNOR          32    ROR
9     AND        21    CLZ           33    ORC.B
10    SH1ADD     22    CTZ           34    REV8
11    SH2ADD     23    CPOP
====  =========  ====  ============  ====  =========

An op with ``fetch_fault`` set raises an instruction access fault with
``mtval`` equal to its pc, whatever its other fields hold. An op the front end
cannot decode is sent with class ``ILLEGAL``. The front end may send ops down a
wrong path after its own misprediction. The engine checks ``npc`` of every
control op and redirects when it is wrong. For any other op the engine assumes
``npc`` is pc + 4 and does not check it, so the front end must only ever
predict pc + 4 for a non-control op.

Redirect port
-------------

``m_redirect_valid`` is a one-cycle pulse with the new fetch pc and the reason.
When it is high the front end discards every op it has not had accepted and
fetches from ``m_redirect_pc``. Ops accepted in the same cycle as the redirect
are discarded by the engine. The front end may present ops of the new path from
the next cycle. There is no handshake, and the front end must take every
redirect.

====  =============  ==========================================================
code  reason         cause
====  =============  ==========================================================
0     ``BRANCH``     a control op resolved with a next pc other than ``npc``
1     ``TRAP``       an exception or interrupt was taken, pc is the trap vector
2     ``MRET``       mret retired, pc is ``mepc``
3     ``FENCE_I``    fence.i retired after the data cache was cleaned, pc is pc + 4
4     ``SERIAL``     a CSR op that writes a CSR retired, pc is pc + 4
5     ``ORDER``      a load that violated memory order is refetched, pc is its pc
6     ``WAKE``       the engine woke from WFI, pc is the pc of the WFI + 4
====  =============  ==========================================================

An ``ORDER`` redirect follows a load that read its data before an older store
to an overlapping address had its address. The older ops have retired, the
load has not, and the trace shows no trap for it. The load retires later from
the refetched path.

Branch port
-----------

``m_branch`` reports each control op when it resolves in the branch unit, at
most one per cycle. A report can come from an op on a wrong path that is later
discarded, so it is a training hint and carries no architectural meaning.

AXI4 master
-----------

The port follows the AXI4 protocol with 128-bit data and 40-bit addresses.
Signals not listed take their AXI default values at the slave (cache, prot,
lock, qos and region are not driven).

===============================  ====  ======  ==================================
signal                           dir   width   use
===============================  ====  ======  ==================================
``m_axi_arvalid/arready``        o/i   1       read address handshake
``m_axi_arid``                   out   5       MSHR number
``m_axi_araddr``                 out   40      16-byte aligned address of the first beat
``m_axi_arlen``                  out   8       always 3 (four beats)
``m_axi_arsize``                 out   3       always 4 (16 bytes)
``m_axi_arburst``                out   2       always WRAP
``m_axi_rvalid/rready``          i/o   1       read data handshake
``m_axi_rid``                    in    5
``m_axi_rdata``                  in    128
``m_axi_rresp``                  in    2
``m_axi_rlast``                  in    1
``m_axi_awvalid/awready``        o/i   1       write address handshake
``m_axi_awid``                   out   5       writeback-buffer entry
``m_axi_awaddr``                 out   40      line-aligned address
``m_axi_awlen``                  out   8       always 3
``m_axi_awsize``                 out   3       always 4
``m_axi_awburst``                out   2       always INCR
``m_axi_wvalid/wready``          o/i   1       write data handshake
``m_axi_wdata``                  out   128
``m_axi_wstrb``                  out   16      always all ones
``m_axi_wlast``                  out   1
``m_axi_bvalid/bready``          i/o   1       write response handshake
``m_axi_bid``                    in    5
``m_axi_bresp``                  in    2
===============================  ====  ======  ==================================

Every transfer is one whole 64-byte line. A line fill is a 4-beat WRAP burst
whose first beat holds the 16 bytes that the missing access needs. A writeback
is a 4-beat INCR burst from the line's first byte. Read IDs are MSHR numbers
(0 to ``NUM_MSHRS`` - 1), so at most ``NUM_MSHRS`` reads are outstanding and
no two have the same ID. Write IDs are writeback-buffer entries (0 to 3). The
slave may return responses of different IDs in any order and may interleave
read beats of different IDs. Once raised, a valid stays high with its payload
stable until the handshake, and no valid depends combinationally on a ready.
Write data may be sent before, with or after its address.

Ordering on one address:

- Two outstanding reads never name the same line.
- A read of a line whose writeback has been issued is not sent before that
  writeback's write response has arrived, so the slave never sees a read
  overtake a write of the same line.
- A writeback never names a line with a read outstanding.
- Reads and writes of different lines may be in flight together, and their
  order is free.

Errors:

- A read response other than OKAY on any beat fails the whole fill. The line is
  not installed. Every load waiting for that line takes a load access fault
  when it reaches the head of the reorder buffer, with ``mtval`` equal to its
  address. A committed store waiting for that line is dropped, bit
  ``FILL_ERROR`` of ``mooestatus`` is set, and local interrupt 16 becomes
  pending.
- An LR or AMO whose line fill fails takes an access fault at the head of
  the reorder buffer (load access fault for LR, store/AMO access fault for an
  AMO), with ``mtval`` equal to its address. An SC reads no line, so the
  write of a successful SC fails as a committed store does.
- A write response other than OKAY sets bit ``WRITE_ERROR`` of ``mooestatus``,
  and local interrupt 16 becomes pending. The line is treated as written.

Interrupt inputs and time
-------------------------

``irq_external``, ``irq_timer`` and ``irq_software`` are level-sensitive and
appear as MEIP, MTIP and MSIP in ``mip``. Bit 16 of ``mip`` is set while
either sticky bit of ``mooestatus`` is set. A source may drop its level at any
time, and ``mip`` follows it. ``mtime`` is read by the ``time`` CSR. It is
sampled when the CSR op executes, so software sees a value between the values
at its issue and its retirement.

Trace port
----------

Up to four ops retire each cycle, and each is reported in one slot of the trace
in the cycle after it retires. ``m_trace_valid`` is a prefix, slot 0 is the
oldest, and the trace of a later cycle is always younger. A trap (exception
or interrupt) is reported alone in slot 0 of its cycle, and the op at that pc
did not retire.

===========================  ======  ================================================
field (per slot)             bits    meaning
===========================  ======  ================================================
``m_trace_valid``            1       slot holds a retired op or a trap
``m_trace_pc``               64      pc of the op
``m_trace_insn``             32      instruction word
``m_trace_priv``             2       privilege the op ran in (0 user, 3 machine)
``m_trace_rd_valid``         1       the op wrote a register other than x0
``m_trace_rd``               5       destination register
``m_trace_rd_value``         64      value written
``m_trace_mem_valid``        1       the op accessed memory
``m_trace_mem_write``        1       the access wrote memory
``m_trace_mem_addr``         64      byte address of the access
``m_trace_mem_size``         2       log2 of the access size in bytes
``m_trace_mem_wdata``        64      data written, in the low bytes
``m_trace_trap_valid``       1       a trap was taken at this pc
``m_trace_trap_interrupt``    1       the trap is an interrupt
``m_trace_trap_cause``       5       exception or interrupt code
``m_trace_trap_tval``        64      value written to ``mtval``
===========================  ======  ================================================

A load reports its address and no write. A store reports address, size and
data. An AMO reports its address, the value written to memory and the old value
in rd. An SC that succeeded reports a write, and a failed SC reports no
memory access. LR reports a read.

Execution rules
---------------

The engine implements RV64IMA, Zicsr, Zifencei, Zba and Zbb in machine and user
mode with bare addressing, as the RISC-V unprivileged and privileged
specifications define them. The rules below are those the specifications leave
to the implementation, or that verification needs.

- Memory is little-endian and every address is physical. An access with any of
  address bits 63 to 40 set takes an access fault.
- A load, store, LR, SC or AMO whose address is not aligned to its size takes
  an address-misaligned exception. Misalignment is checked before the access
  fault. LR raises load causes, and SC and AMOs raise store/AMO causes.
- A jump or taken branch to a target that is not 4-byte aligned raises
  instruction-address-misaligned at the jump, with ``mtval`` equal to the
  target. The jump does not write rd.
- ``mtval`` is the faulting address for misaligned and access faults, the pc
  for an instruction access fault and for EBREAK, the instruction word for an
  illegal instruction, and zero for ECALL and interrupts.
- Traps go to machine mode. ``mepc`` gets the pc, ``mcause`` the cause,
  ``mstatus.MPIE`` gets ``MIE``, ``MIE`` is cleared, ``MPP`` gets the old
  privilege. With ``mtvec`` mode 1 (vectored) an interrupt goes to
  BASE + 4 x cause, and everything else to BASE.
- MRET in machine mode restores the privilege from ``MPP``, sets ``MIE`` from
  ``MPIE``, sets ``MPIE`` and sets ``MPP`` to user. MRET in user mode is
  illegal.
- An interrupt is pending when a bit is set in both ``mip`` and ``mie``, and it
  is taken in user mode always, and in machine mode when ``mstatus.MIE`` is
  set. Priority is MEI, then MSI, then MTI, then local interrupt 16. An
  interrupt is taken at the head of the reorder buffer before the op there
  executes, and the trace reports it at that op's pc. The engine decides
  from ``mip``, ``mie``, ``mstatus`` and the privilege of the cycle before,
  so the trap takes the highest-priority interrupt pending in that cycle,
  and an interrupt can be taken in the first cycle in which its input is low
  again.
- Take cycle 0 as the first cycle in which an interrupt is pending in ``mip``
  and ``mie`` and may be taken. The engine takes it in cycle 2, and the trace
  and the ``TRAP`` redirect show it in cycle 3, unless the head of the
  reorder buffer is held. Each cycle from cycle 2 on in which the head is
  held adds one cycle. The head is held in these cases:

  - The reorder buffer is empty, as it is after every commit-time flush and
    after a wake from WFI. An op accepted at the dispatch port in cycle *a*
    into an empty reorder buffer reaches the head in cycle *a* + 3, so the
    trap is on the trace by cycle *a* + 4, unless that op is a store that
    waits for a full store queue.
  - A CSR op, LR, SC or AMO that reached the head before cycle 2 has not
    retired. This includes its wait for the store queue to drain and its line
    fill. If the op does not flush and a younger op is in the reorder buffer,
    the trap is on the trace in the cycle after the op's own trace slot.
  - FENCE.I is cleaning the data cache.

  No other op holds the head. A divide, a load that misses, and a FENCE or
  WFI that waits for the store queue are abandoned, and the interrupt is
  taken at their pc. In WFI sleep, ``sleep`` falls in cycle 1 and the
  ``WAKE`` redirect is in cycle 2, after which the reorder buffer is empty. A
  trap later than these bounds is a lost interrupt.
- WFI in machine mode waits for the store queue to drain and the data cache to
  go idle, retires and discards every younger op. From the next cycle
  ``s_dispatch_ready`` is low until the wake redirect. Younger loads that were
  already on their way to the data cache can still start line fills, so the
  engine raises ``sleep`` and stops its clock only in a later cycle in which
  the cache is idle again. While ``sleep`` is high no AXI valid is high and no
  AXI transaction is outstanding. The engine sleeps until an interrupt is
  pending in ``mip`` and ``mie``, whatever ``mstatus.MIE`` holds, and such an
  interrupt before ``sleep`` rises ends the wait in the same way. On wake the
  engine lowers ``sleep`` and redirects with reason ``WAKE`` to the op after
  the WFI, and the interrupt is taken there if it is enabled. If an interrupt
  is already pending in ``mip`` and ``mie`` in the cycle of the WFI's trace
  slot, the engine does not raise ``sleep`` and redirects with ``WAKE`` to
  pc + 4 in the next cycle. WFI in user mode is illegal.
- Loads and stores to one address retire in program order with program-order
  values. A store and a younger load that overlap by at least one byte are
  ordered as follows, whatever order their addresses are computed in:

  ==========================================  =====================================================
  when the store's address is known           the load's value
  ==========================================  =====================================================
  before the load's store-queue search        forwarded from the store, or from a younger store
                                              between the two, or read after the store has been
                                              written to the data cache when it covers the load
                                              only in part
  after the load has read its data            the load is refetched with reason ``ORDER`` and
                                              reads again
  ==========================================  =====================================================

  A load never waits for an older store's address except for the one store
  that the store-set predictor names. Loads to addresses that no older store
  overlaps are not held, and their order against older stores is free.
- A younger load that overlaps an SC or AMO waits until the atomic has been
  written to the data cache or has failed.
- FENCE retires once every older store has been written to the data cache.
  A committed store counts as written once the data cache has taken it, also
  while it waits in a miss register for its fill, so its ``FILL_ERROR`` can
  appear after a younger FENCE has retired.
- FENCE.I retires once every older store has been written to the data cache and
  every dirty line has been written back with an OKAY or error response, and
  then redirects with reason ``FENCE_I``. The front end must fetch the new
  instructions from memory after that redirect.
- A CSR op executes at the head of the reorder buffer. One that writes a CSR
  (CSRRW and CSRRWI always, the others when the source is not x0 or zimm is
  not 0) redirects to pc + 4 with reason ``SERIAL`` after it retires.
- A CSR op raises illegal instruction when the CSR does not exist, when the
  privilege is too low for it, or when it would write a read-only CSR.
- ECALL raises cause 8 in user mode and 11 in machine mode. EBREAK raises
  cause 3.
- LR sets a reservation on its address. SC succeeds, writes memory and returns
  0 when the reservation is valid for its address and size, and otherwise
  returns 1 and writes nothing. Any SC and any commit-time flush clear the
  reservation, which covers traps, MRET, CSR writes, FENCE.I, WFI and ordering
  refetches. AMOs, LR and SC execute at the head of the reorder buffer after
  every older store has been written to the data cache.
- ``minstret`` counts retired ops. A trap is not a retired op. ``mcycle``
  counts cycles in which the engine clock runs. A CSR read of ``minstret``
  returns the count before the reading op retires, and a write of ``mcycle``
  or ``minstret`` sets the value seen by the next op. The op that writes
  ``mcountinhibit.IR`` is counted in ``minstret`` by the value it writes.

CSR map
-------

=================  =======  ==========  ============  ===========================================
CSR                address  access      reset         contents
=================  =======  ==========  ============  ===========================================
``cycle``          0xC00    U read      --            ``mcycle``, if ``mcounteren.CY`` or machine mode
``time``           0xC01    U read      --            ``mtime``, if ``mcounteren.TM`` or machine mode
``instret``        0xC02    U read      --            ``minstret``, if ``mcounteren.IR`` or machine mode
``mstatus``        0x300    M rw        MPP = 0       MIE, MPIE, MPP (0 or 3), MPRV, TW; UXL reads 2
``misa``           0x301    M read      --            MXL = 2, extensions A, I, M, U; writes ignored
``mie``            0x304    M rw        0             MSIE, MTIE, MEIE, bit 16
``mtvec``          0x305    M rw        0             BASE in bits 63:2, MODE 0 or 1 in bit 0
``mcounteren``     0x306    M rw        0             CY, TM, IR
``mcountinhibit``  0x320    M rw        0             CY (bit 0), IR (bit 2) and bits 3 to 11 stop the counters, bit 1 and bits 63:12 read 0
``mscratch``       0x340    M rw        0
``mepc``           0x341    M rw        0             bits 1:0 read 0
``mcause``         0x342    M rw        0             bit 63 interrupt, bits 4:0 code, bits 62:5 read 0
``mtval``          0x343    M rw        0
``mip``            0x344    M read      --            MSIP, MTIP, MEIP, bit 16; writes ignored
``mcycle``         0xB00    M rw        0
``minstret``       0xB02    M rw        0
``mhpmcounter3``   0xB03    M rw        0             counters 3 to 11 (0xB03 to 0xB0B), see below
``mhpmcounter12``  0xB0C    M rw        0             counters 12 to 31 (0xB0C to 0xB1F) read 0, writes ignored
``mhpmevent3``     0x323    M rw        --            events 3 to 31 (0x323 to 0x33F) read fixed numbers, see below
``mvendorid``      0xF11    M read      0
``marchid``        0xF12    M read      0
``mimpid``         0xF13    M read      0
``mhartid``        0xF14    M read      0
``mspecctl``       0x7C0    M rw        0x20          speculation control, see below
``mooestatus``     0x7C1    M rw        0             sticky error bits, see below
=================  =======  ==========  ============  ===========================================

A write of an unsupported ``MPP`` value (1 or 2) leaves ``MPP`` at 0.
``mstatus.TW`` is writable, and WFI is illegal in user mode whatever it holds.
``MPRV`` is writable and has no effect with bare addressing. A write of
``mtvec`` keeps bit 1 at 0.

``mspecctl``:

======  =================  ===================================================
bits    field              meaning
======  =================  ===================================================
0       ``NO_ADDR_PRED``   disables load-address prediction
1       ``NO_HIT_SPEC``    disables hit speculation
7:4     ``RESERVE``        rows per queue kept for unissued ops, reset 2
======  =================  ===================================================

``NO_HIT_SPEC`` and ``NO_ADDR_PRED`` act through the speculation governor, and
``RESERVE`` sets each issue queue's row-reserve cap to its depth less
``RESERVE``. A ``RESERVE`` of 0 acts as 1 and reads back as 0, because a
queue whose every row holds an issued op with pending tags would hold
dispatch until those tags resolve, past the 16-cycle bound. With
``NO_ADDR_PRED`` set, no load is predicted. With ``NO_HIT_SPEC`` set, loads
that are not predicted take no tag and wake their dependents by the
load-store unit's announcement. The write flushes the engine after it
retires, so no tag is owned when the new value takes effect. The three fields
read back what was written, and bits 3:2 and 63:8 read 0.

``mooestatus``:

======  ================  ======================================================
bits    field             meaning
======  ================  ======================================================
0       ``WRITE_ERROR``   a writeback received a non-OKAY response
1       ``FILL_ERROR``    a fill for a committed store received a non-OKAY response
======  ================  ======================================================

The bits are set by hardware and written by software, and ``mip`` bit 16
follows their OR. A hardware set in the same cycle as a software write wins.

Performance counters
--------------------

Nine 64-bit counters, ``mhpmcounter3`` to ``mhpmcounter11``, count engine
events from reset. Machine mode reads and writes them as it does ``mcycle``,
and a write sets the value seen by the next op. Bit *n* of ``mcountinhibit``
stops ``mhpmcounter``\ *n*. The events are fixed. ``mhpmevent``\ *n* reads
*n* - 2 for *n* from 3 to 11 and 0 above, and ignores writes.
``mhpmcounter12`` to ``mhpmcounter31`` read 0 and ignore writes. The user-mode
copies (``hpmcounter3`` and up, 0xC03 to 0xC1F) are not built, and an access to
them raises illegal instruction.

=================  =======  =====  ======================================================================
counter            address  event  counts, per cycle
=================  =======  =====  ======================================================================
``mhpmcounter3``   0xB03    1      issues: rows selected in IQ0, IQ1 and MQ, first issues and reissues alike
``mhpmcounter4``   0xB04    2      replayed issues: rows reissued by the verification queue
``mhpmcounter5``   0xB05    3      misspeculations: tags carried by ``tag_misspeculate``, a killed load's included
``mhpmcounter6``   0xB06    4      hit-speculated loads: loads dispatched with a tag and without a used address prediction
``mhpmcounter7``   0xB07    5      predicted loads: loads dispatched with a tag and a used address prediction
``mhpmcounter8``   0xB08    6      predicted loads whose check passed: the address matched and, unless
                                   the predicted access had delivered, the load's own read hit or forwarded
``mhpmcounter9``   0xB09    7      ordering flushes: commit-time flushes with reason ``ORDER``
``mhpmcounter10``  0xB0A    8      throttled cycles: the governor's throttle level is 1 or 2
``mhpmcounter11``  0xB0B    9      miss-stall cycles: no op retires, the reorder buffer is not empty and
                                   the data cache is busy (an MSHR, a writeback, a buffered store, a
                                   sequencer job or a clean)
=================  =======  =====  ======================================================================

The replayed share of issues is ``mhpmcounter4`` / ``mhpmcounter3``. A
reissued row is counted in ``mhpmcounter4`` when it is reissued and again in
``mhpmcounter3`` when it is selected again.

An event is added to its counter one cycle after it happens, because the
counts pass a register on the way to the adders. A write wins over the count
of its cycle, and no event is counted while the engine clock is stopped in WFI.
An inhibited counter holds its value exactly, so software can read it back.

Requests that meet
------------------

====================================================  =============================================
case                                                  outcome
====================================================  =============================================
branch redirect and commit-time flush in one cycle    the flush wins, its pc is the redirect pc
redirect and dispatch in one cycle                    the accepted ops are discarded
two interrupts pending                                MEI, MSI, MTI, 16, in that order
interrupt pending and exception at the head           the interrupt is taken first
a load and an older store to overlapping bytes        the load returns the store's bytes
a load and a younger store to the same bytes          the load returns the older value
two stores to one byte                                memory holds the younger store's byte
read of a line with a writeback in flight             the read waits for the write response
hardware set and software write of ``mooestatus``     the hardware set wins for its bit
``mip`` bit set and the interrupt input dropped       the bit follows the input, there is no latch
====================================================  =============================================
