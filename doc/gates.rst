Gate-level checks
=================

The synthesized netlist of a full-size top is simulated twice. In Icarus
Verilog with the PDK cell models it must leave reset from an unknown state
with every control output known, and in Verilator it must pass one top-level
test with the unchanged testbench. You run both with ``make gates``, which is
not part of CI. ``GATES_TOP`` picks the top.

.. list-table::
   :header-rows: 1
   :widths: 22 30 24 24

   * - ``GATES_TOP``
     - Reset bench include
     - Test
     - Bench file list
   * - ``dmp_top`` (default)
     - ``dv/gates/dmp_top_reset.vh``
     - ``top_smoke``
     - ``dv/gates/top_gates.f``
   * - ``dmp_hsr_top``
     - ``dv/gates/dmp_hsr_top_reset.vh``
     - ``hsr_top_smoke``
     - ``dv/gates/hsr_top_gates.f``
   * - ``dmp_tc_top``
     - ``dv/gates/dmp_tc_top_reset.vh``
     - ``tc_top_smoke``
     - ``dv/gates/tc_top_gates.f``

Netlist
-------

The netlist is the layout flow's synthesis result (``1_2_yosys.v``), the same
one that ``make synth`` times. ``make gates`` takes it from ``build/synth``
when it is newer than every file in ``rtl/``, ``syn/config.mk`` and
``syn/constraint.sdc``. Otherwise it runs the flow's synthesis step again in
``build/gates/<top>/synth``, which took 3 to 13 minutes in the runs under
Results and takes longer on a loaded machine.

``make gates`` counts the cells of the netlist before it simulates it. A flop
without reset is one whose ``RESET_B`` pin is tied high, and it starts
unknown.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Top
     - Cells
     - Flops
     - Flops without reset
     - SRAM macros
   * - ``dmp_top``
     - 195,595
     - 19,628
     - 14,583
     - 22
   * - ``dmp_hsr_top``
     - 32,612
     - 4,941
     - 2,524
     - 6
   * - ``dmp_tc_top``
     - 184,515
     - 17,789
     - 12,986
     - 4

The SRAM macros are simulated with the models in
``dv/gates/dmp_sram_models.v``, which have the port lists of the
PDK models.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Model behavior
   * - Read (``MEN`` and ``REN``)
     - ``DOUT`` shows the addressed word after the next clock edge
   * - Write (``MEN`` and ``WEN``)
     - Bits with ``BM`` set take ``DIN``, and with ``REN`` also set the merged
       word appears on ``DOUT``
   * - No access
     - ``DOUT`` keeps its value
   * - Unknown ``MEN``, ``WEN``, ``REN`` or address
     - ``DOUT`` becomes unknown, and a possible write spoils the addressed word,
       or every word when the address is unknown
   * - Start
     - Every word is unknown, and there is no reset

``A_DLY`` and the BIST inputs are ignored. Both ports of a two-port macro act
on one array, and a read of a word written in the same cycle returns the old
word.

Reset from X
------------

One reset bench, ``dv/gates/tb_gates_reset.v``, serves every top. It includes
the file of the top that ``GATES_TOP`` names, which holds the instance, the
checks of the top's own outputs, the inputs it drives in each cycle and the
registers it reads. The bench runs the netlist in Icarus Verilog 13 with
``libs.ref/sg13g2_stdcell/verilog`` and ``-gno-specify``, so every flop and
SRAM word starts unknown. ``rst_n`` is low for 6 cycles from time 0 with every
input at 0, except that ``tod_ns`` of ``dmp_top`` and ``dmp_tc_top`` counts up
by 12 or 13 ns a cycle. Cycle r is the first cycle with ``rst_n`` high. The
outputs are compared four-state before every clock edge, so an unknown bit
fails.

These outputs are checked in the same way for every top. I is the length of
the initialization after the reset synchronizer, 1,024 cycles for ``dmp_top``
and ``dmp_hsr_top`` and 0 for ``dmp_tc_top``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Expected
   * - ``irq``
     - 0 in every cycle, including reset
   * - ``ready``
     - 0 up to cycle r + 1 + I and 1 from cycle r + 2 + I
   * - ``pready``
     - 0 up to cycle r + 1, then 1 exactly in the access cycles
   * - ``pslverr``
     - From cycle r + 2, 1 in the access cycle to an unlisted offset (0x01C
       of ``dmp_top``, 0x028 of ``dmp_hsr_top``, 0x03C of ``dmp_tc_top``)
       and 0 otherwise
   * - ``prdata``
     - From cycle r + 2, the register value in a read access cycle. In other
       cycles it must be 0 for ``dmp_top`` and ``dmp_hsr_top`` and known for
       ``dmp_tc_top``, whose specification does not give its idle value.

The outputs of each top's own ports are checked as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Top
     - Output
     - Expected
   * - ``dmp_top``
     - ``verdict_valid``
     - 0 in every cycle, including reset
   * - ``dmp_top``
     - Other verdict outputs
     - 0 from cycle r + 2
   * - ``dmp_hsr_top``
     - ``verdict_head_valid``, ``verdict_end_valid``
     - 0 in every cycle, including reset
   * - ``dmp_hsr_top``
     - Other verdict outputs
     - 0 from cycle r + 2
   * - ``dmp_tc_top``
     - ``stamp_valid``
     - 0 in every cycle, including reset
   * - ``dmp_tc_top``
     - ``stamp``
     - 0 from cycle r + 2
   * - ``dmp_tc_top``
     - ``tx_in_tready``
     - 0 up to cycle r + 1 and all ones from cycle r + 2
   * - ``dmp_tc_top``
     - ``tx_out_tvalid[p]``
     - 0 up to cycle r + 1, 1 from cycle r + 2 to cycle r + 2 + 2p, then 0
   * - ``dmp_tc_top``
     - ``tx_out_tkeep``, ``tx_out_tlast``, ``tx_out_tuser``
     - Known from cycle r + 2, and 0, 1 and 1 for port p while
       ``tx_out_tvalid[p]`` is high

The MAC of port p raises ``tx_out_tready[p]`` in cycle r + 2 + 2p, so it takes
the null abort beat that the engine offers after reset in that cycle. The
transmit data bus is not checked.

The first read of ``ID`` has its setup phase in cycle r. Its access phase
waits with ``pready`` low in cycle r + 1 and completes in cycle r + 2. Every
read holds its access phase while ``pready`` is low, and a read that gets no
``pready`` within 5 cycles fails. The bench then reads the registers below,
each expecting its reset value, waits with the bus idle until 2 cycles after
``ready`` rises, reads ``ID`` again and reads the registers after ``ready``.
The run ends 40 cycles after the last read.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Top
     - Reset values read
     - Read after ``ready``
   * - ``dmp_top``
     - ``STATUS``, ``INT_STATUS``, ``QUEUE_THRESHOLD``, ``QUEUE_AGE_LIMIT``,
       ``ACTION_0``, ``ACTION_1``, during initialization
     - ``STATUS`` (``READY`` set), ``QUEUE_LEVEL``
   * - ``dmp_hsr_top``
     - ``CTRL``, ``OPTIONS``, ``STATUS``, ``FORGET_TIME``, ``SEQ_COUNTER``,
       ``IRQ_STATUS``, ``IRQ_ENABLE``, the first ``TABLE_DATA`` word and
       counter 0, during initialization
     - ``STATUS`` (``READY`` set), counter 1
   * - ``dmp_tc_top``
     - ``CTRL`` to ``CAPTURE_DROP_COUNT``, ``COMMAND``, ``CAPTURE_WORD3``,
       ``RX_LATENCY`` and ``LINK_DELAY`` of port 7
     - ``TOD_STEP_COUNT``, ``INT_STATUS``, ``CNT_UNCHANGED``,
       ``CNT_RESET_DROP`` and ``CNT_DAMAGED`` of port 7, all 0 after every
       abort beat was taken

Top-level test
--------------

Verilator cannot run the user-defined primitives of the PDK cell models, so
Yosys first reads the standard-cell Liberty file
(``sg13g2_stdcell_typ_1p20V_25C.lib``) with ``read_liberty
-ignore_miss_func``, replaces every cell by its Liberty function, flattens the
netlist and writes it to ``build/gates/<top>/netlist_cells.v``. The script
fails if any cell is left without a function. The bench file list is the
regression's (``dv/benches/top.f``, ``dv/benches/hsr_top.f`` or
``dv/benches/tc_top.f``) with the netlist and the macro models in place of the
RTL and without the bound checkers, whose target modules no longer exist. The
HSR/PRP and transparent-clock testbenches import the types of
``dmp_hsr_pkg`` and ``dmp_tc_pkg``, so these packages stay in their lists.
The testbench top connects every port by name, and the packed testbench
signals match the flat vectors of the netlist ports, so the testbench is used
unchanged.

The bench is built with the regression's Verilator options and runs its test
with seed 1 and random initial values. It is judged as in the regression, by
its ``TEST PASSED`` line and the absence of any error. The transparent-clock
test writes its capture files to ``build/gates/dmp_tc_top/pcap`` and decodes
them with tshark, as in the regression.

Running
-------

You need ``PDK_ROOT`` and ``FLOW_HOME`` set, and Yosys, Icarus Verilog and
Verilator on ``PATH``, and tshark for ``dmp_tc_top``. Results and logs go to
``build/gates/<top>``.

.. code-block:: sh

   make gates
   make gates GATES_TOP=dmp_hsr_top
   make gates GATES_TOP=dmp_tc_top

Each check prints its progress, then ``PASS`` or ``FAIL`` with its log. The
run ends with its run time and a count of the passed and failed checks, and
the target fails if any check fails or cannot run. With a current netlist a
run takes 4 to 23 minutes, most of it the Verilator build.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 52

   * - Top
     - Check
     - Result
     - Measured
   * - ``dmp_top``
     - Reset from X
     - pass
     - 11,824 comparisons over 1,080 cycles with no error, ``ready`` in
       cycle r + 1,026, ``ID`` read as 0x444D5001 in cycle r + 2
   * - ``dmp_top``
     - ``top_smoke``
     - pass
     - 24 verdicts at a latency of 23 cycles, 353 register reads and 40 state
       reads matching the model (one more read not predictable)
   * - ``dmp_hsr_top``
     - Reset from X
     - pass
     - 15,048 comparisons over 1,080 cycles with no error, ``ready`` in
       cycle r + 1,026, ``ID`` read as 0x48530100 in cycle r + 2
   * - ``dmp_hsr_top``
     - ``hsr_top_smoke``
     - pass
     - 2 frames with their 2 head and 2 end verdicts, 76 register reads
       and 8 table words matching the model
   * - ``dmp_tc_top``
     - Reset from X
     - pass
     - 1,383 comparisons over 97 cycles with no error, ``ready`` in cycle
       r + 2, ``ID`` read as 0x54430100 in cycle r + 2, the abort beats of
       ports 0 to 7 taken in cycles r + 2 to r + 16
   * - ``dmp_tc_top``
     - ``tc_top_smoke``
     - pass
     - 17 frames matching the model (5 corrected), 10 stamps, 1 capture
       record and 92 register reads, 5 corrections within 0.5 ns of the
       wire, and 15 PTP frames each way decoded by tshark with no difference

The figures come from one run of ``make gates`` for each top, each on the
current RTL of its block. The ``dmp_top`` run took the netlist of ``make
synth`` on the RTL with the registered taps and queue records. The
``dmp_hsr_top`` run synthesized its own netlist. The ``dmp_tc_top`` run took
the netlist of ``make synth SYNTH_TOP=dmp_tc_top`` on the RTL with the
register fixes (``irq`` and the capture pop) and the named corrector counter
events. The ``dmp_top`` and ``dmp_tc_top`` runs shared the machine with
several layouts, which slowed synthesis and the Verilator build.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Top
     - Synthesis
     - ``make gates``
   * - ``dmp_top``
     - about 50 min, ``make synth`` before the run
     - 66 min 47 s
   * - ``dmp_hsr_top``
     - 3 min, within the run
     - 7 min 23 s
   * - ``dmp_tc_top``
     - 9 min 40 s, ``make synth`` before the run
     - 36 min 50 s

Both checks run at zero delay on the netlist before placement, so they cover
function and reset, not timing. The netlist has no clock tree and no hold
buffers yet, and no routed netlist of a full-size top is simulated.
Verilator has two-state values, so unknown values are checked only in the
Icarus run.
