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
     - Reset bench
     - Test
     - Bench file list
   * - ``dmp_top`` (default)
     - ``dv/gates/tb_gates_reset.v``
     - ``top_smoke``
     - ``dv/gates/top_gates.f``
   * - ``dmp_hsr_top``
     - ``dv/gates/tb_gates_hsr_reset.v``
     - ``hsr_top_smoke``
     - ``dv/gates/hsr_top_gates.f``

Netlist
-------

The netlist is the layout flow's synthesis result (``1_2_yosys.v``), the same
one that ``make synth`` times. ``make gates`` takes it from ``build/synth``
when it is newer than every file in ``rtl/``, ``syn/config.mk`` and
``syn/constraint.sdc``. Otherwise it runs the flow's synthesis step again in
``build/gates/<top>/synth``, which takes 5 to 30 minutes depending on the
load of the machine.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Top
     - Cells
     - Flops, of which without reset
     - SRAM macros
   * - ``dmp_top``
     - 192,440
     - 18,853, 13,827
     - 22
   * - ``dmp_hsr_top``
     - 32,612
     - 4,941, 2,524
     - 6

A flop without reset starts unknown. The SRAM macros are simulated with the
models in ``dv/gates/dmp_sram_models.v``, which have the port lists of the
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

The reset bench runs the netlist in Icarus Verilog 13 with
``libs.ref/sg13g2_stdcell/verilog`` and ``-gno-specify``, so every flop and
SRAM word starts unknown. ``rst_n`` is low for 6 cycles from time 0 with
every input at 0 (``tod_ns`` of ``dmp_top`` counts). Cycle r is the first
cycle with ``rst_n`` high. The outputs are compared four-state before every
clock edge, so an unknown bit fails.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Output
     - Expected
   * - ``verdict_valid`` of ``dmp_top``, ``verdict_head_valid`` and
       ``verdict_end_valid`` of ``dmp_hsr_top``, ``irq``
     - 0 in every cycle, including reset
   * - ``ready``
     - 0 up to cycle r + 1,025 and 1 from cycle r + 1,026
   * - ``pready``
     - 0 up to cycle r + 1, then 1 exactly in the access cycles
   * - ``pslverr``
     - From cycle r + 2, 1 in the access cycle to an unlisted offset (0x01C
       of ``dmp_top``, 0x028 of ``dmp_hsr_top``) and 0 otherwise
   * - ``prdata``
     - From cycle r + 2, the register value in a read access cycle and 0
       otherwise
   * - Other verdict outputs
     - 0 from cycle r + 2

The first read of ``ID`` has its setup phase in cycle r + 1 and completes in
cycle r + 2. During initialization the ``dmp_top`` bench reads ``STATUS``,
``INT_STATUS``, ``QUEUE_THRESHOLD``, ``QUEUE_AGE_LIMIT``, ``ACTION_0`` and
``ACTION_1``, and the ``dmp_hsr_top`` bench reads ``CTRL``, ``OPTIONS``,
``STATUS``, ``FORGET_TIME``, ``SEQ_COUNTER``, ``IRQ_STATUS``, ``IRQ_ENABLE``,
the first ``TABLE_DATA`` word and counter 0. Each expects its reset value.
After ``ready`` each bench reads ``ID``, ``STATUS`` (``READY`` set) and one
counter or level register. The run ends 40 cycles later.

Top-level test
--------------

Verilator cannot run the user-defined primitives of the PDK cell models, so
Yosys first reads the standard-cell Liberty file
(``sg13g2_stdcell_typ_1p20V_25C.lib``) with ``read_liberty
-ignore_miss_func``, replaces every cell by its Liberty function, flattens the
netlist and writes it to ``build/gates/<top>/netlist_cells.v``. The script
fails if any cell is left without a function. The bench file list is the
regression's (``dv/benches/top.f`` or ``dv/benches/hsr_top.f``) with the
netlist and the macro models in place of the RTL and without the bound
checkers, whose target modules no longer exist. The HSR/PRP testbench
imports the types of ``dmp_hsr_pkg``, so that package stays in its list.
The testbench top connects
every port by name, and the packed testbench signals match the flat vectors
of the netlist ports, so the testbench is used unchanged.

The bench is built with the regression's Verilator options and runs its test
with seed 1 and random initial values. It is judged as in the regression, by
its ``TEST PASSED`` line and the absence of any error.

Running
-------

You need ``PDK_ROOT`` and ``FLOW_HOME`` set, and Yosys, Icarus Verilog and
Verilator on ``PATH``. Results and logs go to ``build/gates/<top>``.

.. code-block:: sh

   make gates
   make gates GATES_TOP=dmp_hsr_top

Each check prints its progress, then ``PASS`` or ``FAIL`` with its log. The
last line counts the passed and failed checks, and the target fails if any
check fails or cannot run. With a current netlist a run takes 7 to 20
minutes, most of it the Verilator build.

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
     - 24 verdicts at a latency of 22 cycles, 354 register reads and 40 state
       reads matching the model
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

The ``dmp_top`` figures are from the RTL with the registered scheduler token.
Both checks run at zero delay on the netlist before placement, so they cover
function and reset, not timing. The netlist has no clock tree and no hold
buffers yet, and no routed netlist of a full-size top is simulated.
Verilator has two-state values, so unknown values are checked only in the
Icarus run.
