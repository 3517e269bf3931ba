Gate-level checks
=================

The synthesized netlist of the full-size ``dmp_top`` is simulated twice. In
Icarus Verilog with the PDK cell models it must leave reset from an unknown
state with every control output known, and in Verilator it must pass the
top-level test ``top_smoke`` with the unchanged testbench. You run both with
``make gates``, which is not part of CI.

Netlist
-------

The netlist is the layout flow's synthesis result (``1_2_yosys.v``), the same
one that ``make synth`` times. ``make gates`` takes it from ``build/synth``
when it is newer than every file in ``rtl/``, ``syn/config.mk`` and
``syn/constraint.sdc``. Otherwise it runs the flow's synthesis step again in
``build/gates/synth``, which takes about 5 minutes. The netlist holds 203,601
cells, of which 20,145 are flops and 22 are SRAM macros. Of the flops, 15,299
have no reset and start unknown.

The SRAM macros are simulated with the models in
``dv/gates/dmp_sram_models.v``, which have the port lists of the PDK models.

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

``dv/gates/tb_gates_reset.v`` runs the netlist in Icarus Verilog 13 with
``libs.ref/sg13g2_stdcell/verilog`` and ``-gno-specify``, so every flop and
SRAM word starts unknown. ``rst_n`` is low for 6 cycles from time 0 with
every input at 0 except ``tod_ns``, which counts. Cycle r is the first cycle
with ``rst_n`` high. The outputs are compared four-state before every clock
edge, so an unknown bit fails.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Output
     - Expected
   * - ``verdict_valid``, ``irq``
     - 0 in every cycle, including reset
   * - ``ready``
     - 0 up to cycle r + 1,025 and 1 from cycle r + 1,026
   * - ``pready``
     - 0 up to cycle r + 1, then 1 exactly in the access cycles
   * - ``pslverr``
     - From cycle r + 2, 1 in the access cycle to the unlisted offset 0x01C and
       0 otherwise
   * - ``prdata``
     - From cycle r + 2, the register value in a read access cycle and 0
       otherwise
   * - Other verdict outputs
     - 0 from cycle r + 2

The first read of ``ID`` has its setup phase in cycle r + 1 and completes in
cycle r + 2. During initialization the bench reads ``STATUS``,
``INT_STATUS``, ``QUEUE_THRESHOLD``, ``QUEUE_AGE_LIMIT``, ``ACTION_0`` and
``ACTION_1`` and expects their reset values. After ``ready`` it reads ``ID``,
``STATUS`` (``READY`` set) and ``QUEUE_LEVEL``. The run ends 40 cycles later.

Top-level test
--------------

Verilator cannot run the user-defined primitives of the PDK cell models, so
Yosys first reads the standard-cell Liberty file
(``sg13g2_stdcell_typ_1p20V_25C.lib``) with ``read_liberty
-ignore_miss_func``, replaces every cell by its Liberty function, flattens the
netlist and writes it to ``build/gates/netlist_cells.v``. The script fails if
any cell is left without a function. ``dv/gates/top_gates.f`` is the bench
file ``dv/benches/top.f`` with the netlist and the macro models in place of
the RTL and without the bound checkers, whose target modules no longer exist.
``tb_top`` connects every port by name, and the packed testbench signals match
the flat vectors of the netlist ports, so the testbench is used unchanged.

The bench is built with the regression's Verilator options and runs
``top_smoke`` with seed 1 and random initial values. It is judged as in the
regression, by its ``TEST PASSED`` line and the absence of any error.

Running
-------

You need ``PDK_ROOT`` and ``FLOW_HOME`` set, and Yosys, Icarus Verilog and
Verilator on ``PATH``. Results and logs go to ``build/gates``.

.. code-block:: sh

   make gates

Each check prints its progress, then ``PASS`` or ``FAIL`` with its log. The
last line counts the passed and failed checks, and the target fails if any
check fails or cannot run. With a current netlist the run takes about 7
minutes, most of it the Verilator build.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Check
     - Result
     - Measured
   * - Reset from X
     - pass
     - 11,824 comparisons over 1,080 cycles with no error, ``ready`` in
       cycle r + 1,026, ``ID`` read as 0x444D5001 in cycle r + 2
   * - ``top_smoke``
     - pass
     - 24 verdicts at a latency of 21 cycles, 336 register reads and 40 state
       reads matching the model

Both checks run at zero delay on the netlist before placement, so they cover
function and reset, not timing. The netlist has no clock tree and no hold
buffers yet, and no routed netlist of the full-size design is simulated.
Verilator has two-state values, so unknown values are checked only in the
Icarus run.
