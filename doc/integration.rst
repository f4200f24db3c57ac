Integration guide
=================

This guide is for the SoC team that instantiates ``elb_ddrc``. The block-level specification is
``doc/architecture.rst``; the register map and the firmware bring-up order are in
``doc/registers.rst``.

.. contents::
   :local:

Instantiation
-------------

``rtl/top/elb_ddrc.sv`` is the top level. Its file list is ``rtl/elb_ddrc.f`` (paths relative to
the repository root, with ``+incdir+rtl/pkg``). Parameters:

``CFG_NAME``
   ``"vision_main"`` (default) or ``"dashcam_lite"``: selects a shipped configuration.
``CFG``
   an ``elb_pkg::elb_cfg_t`` constant; defaults to the configuration named by ``CFG_NAME``. A
   configuration outside the bounds of ``elb_pkg::elb_cfg_ok`` stops elaboration.

Ports are flat vectors indexed by AXI port (``[NP-1:0]``) and by DFI phase (``[NPH-1:0]``,
``NPH`` = DFI ratio), so the top has no struct ports.

Clocks and resets
-----------------

=============  ==========  ==============================================================
clock          frequency   domain
=============  ==========  ==============================================================
``core_clk``   400 MHz     scheduler, data buffers, ECC, register file, DFI, fault outputs
``aclk[p]``    500 MHz     AXI port ``p`` (each asynchronous to all others)
``pclk``       100 MHz     APB4 register interface
=============  ==========  ==============================================================

``core_rst_n``, ``aresetn[p]`` and ``presetn`` are active low, asserted asynchronously and released
synchronously inside the block (``elb_rst_sync``). Assert ``core_rst_n`` together with every
``aresetn`` to reset the controller; the behaviour of a single AXI port's reset under traffic is
specified in ``doc/units/port.rst``. All DFI signals are synchronous to ``core_clk``.

Scan (``test_mode``)
~~~~~~~~~~~~~~~~~~~~

``test_mode`` = 1 forces every clock gate open and passes the asynchronous resets straight through
every synchronizer that drives a reset, so the tester controls each reset net directly:

* ``elb_rst_sync`` (core reset, ``presetn`` in the register block, ``aresetn`` in each port, in
  both of its domains): the output follows the asynchronous input;
* ``elb_fifo_async`` (the five AXI channel FIFOs of every port): its two reset synchronizers
  pass the AND of the write-side and read-side resets straight through;
* the port's flush hold: the core-side FIFO reset is ``core_rst_n`` instead of the flush flop.

Synchronizers of data and handshake levels (``elb_sync_bit``, ``elb_sync_pulse``,
``elb_sync_reqack``) drive no reset and are not bypassed; in scan their flops are ordinary scan
flops. ``test_mode`` must be static during functional operation. The flow's SDC
(``syn/elb_ddrc.sdc``) times functional mode only: ``set_case_analysis 0 [get_ports test_mode]``
selects the synchronized resets, so the bypass multiplexers' scan inputs are not timed; a scan
timing run uses ``set_case_analysis 1`` on the same port and its own scan-clock constraints.

AXI4
----

Six (``vision_main``) or two (``dashcam_lite``) AXI4 slave ports with the full AW, W, B, AR and R
channels (ID, LEN, SIZE, BURST, LOCK, CACHE, PROT, QOS, STRB, RESP, LAST). INCR, WRAP and FIXED
bursts of up to 256 beats and every size up to the data width are accepted; exclusive accesses are
supported by a per-port monitor. ``AxCACHE`` is accepted and not used. ``AxPROT`` feeds the
address firewall: ``AxPROT[1]`` = 0 marks a secure access, which regions with ``FW_ATTR.SEC`` set
require; the interconnect must drive the master's real AxPROT (a port whose AxPROT inputs are tied
reaches only what the tie value allows). The firewall checks each access against up to 16
(``vision_main``) or 8 (``dashcam_lite``) regions with read and write permission per port
(doc/registers.rst, "Address firewall"); at reset it allows every access, so an SoC that does not
use it needs no programming. Responses: OKAY, EXOKAY, SLVERR (decode error, firewall denial,
uncorrectable or poisoned data, read timeout).

APB4
----

12-bit address, 32-bit data, ``PSTRB`` honoured, ``PREADY`` wait states while the access crosses
into ``core_clk``, ``PSLVERR`` for undefined addresses.

DFI
---

The controller is the DFI MC side, at frequency ratio 1:4 (``vision_main``) or 1:2
(``dashcam_lite``). Per-phase signals are vectors indexed by phase; phase 0 is the first DRAM clock
of a core cycle. Row commands use phase ``row_phase`` and column commands ``col_phase`` of the
configuration; the other phases carry deselects.

* Command: ``dfi_address`` (A17..A0), ``dfi_bank``, ``dfi_bg``, ``dfi_act_n``, ``dfi_ras_n``,
  ``dfi_cas_n``, ``dfi_we_n``, ``dfi_cs_n`` per rank, ``dfi_cke`` and ``dfi_odt`` per rank,
  ``dfi_reset_n``, ``dfi_parity_in`` (even parity over the DDR4 parity coverage when CA parity is
  enabled), ``dfi_alert_n`` from the PHY.
* Write data: ``dfi_wrdata`` per phase carries two beats (even beat in the low half), each beat
  ``dq_data_w`` data bits then ``dq_check_w`` check bits; ``dfi_wrdata_en``; ``dfi_wrdata_mask``
  one bit per byte lane per beat (1 = masked).
* Read data: ``dfi_rddata_en`` at the programmed ``trddata_en``; ``dfi_rddata`` and
  ``dfi_rddata_valid`` in the same layout; the controller realigns data arriving at any phase.
* Update, low-power, status and training signals as listed in the top level. Units not yet built
  drive their outputs inactive (see the README's known issues).

The PHY is expected to take the DFI timing parameters ``tphy_wrlat``, ``tphy_wrdata``,
``trddata_en`` as programmed in the controller's registers (in DRAM clocks) and to return read
data in issue order.

Q-channel and safety outputs
----------------------------

``qreq_n``, ``qaccept_n``, ``qdeny``, ``qactive``: the SoC quiesce handshake (power unit).
``fault_ce`` and ``fault_ue``: level outputs, high while any correctable / uncorrectable fault
status bit is set; ``irq``: the interrupt, high while an enabled interrupt status bit is set.

Shipped configurations
----------------------

See ``doc/architecture.rst``, "Configurations".

Build, lint, test and synthesis
-------------------------------

The flow uses Verilator 5.052, slang 11, Yosys 0.69 with ``read_slang``, SymbiYosys with the
Yices SMT solver (``make formal``), Verible, and for implementation the OpenROAD flow scripts
with the ASAP7 platform (``FLOW_HOME``). These are installed on the build host beforehand;
``.ci/run`` checks for them and fails when one is missing, and installs the Debian packages it
calls directly.

==================================================  ============================================
command                                             what it does
==================================================  ============================================
``make lint``                                       Verilator ``-Wall`` and slang on both
                                                    configurations, Verible format check; waivers
                                                    in ``lint/`` with their reasons
``make test CFG=<cfg> TEST=<test> SEED=<n>``        one top-level test (``dv/tests/``)
``make regress``                                    the CI lists ``dv/tests/ci_tests.txt`` and
                                                    ``dv/unit/unit_tests.txt``
``make regress-build``                              every binary of the CI lists, in one make -j
``make regress-long``                               further seeds and the device model's self-test
``make coverage``                                   after ``make regress``: line and branch
                                                    coverage of ``rtl/`` per unit and whole, and
                                                    every cover point's bins, from the data files
                                                    of the CI runs (``doc/testplan.rst``,
                                                    "Coverage collection")
``make utest UTEST=<name> SEED=<n>``                one unit testbench (``dv/unit/<name>/``)
``make elab``                                       Yosys elaboration of both configurations; fails
                                                    on latches, loops, undriven or multiply driven
                                                    nets
``make formal``                                     SymbiYosys proofs of ``dv/formal/`` by
                                                    k-induction, one line per proof; fails on any
                                                    proof that is not PASS
``make mutants``                                    the planted faults of
                                                    ``dv/mutants/mutants.txt``, each on a copy of
                                                    the tree against its test; fails on an error
                                                    row or an unwaived survivor
``make synth CFG=<cfg>``, ``make pnr CFG=<cfg>``    ASAP7 synthesis and place and route unit by
                                                    unit ("Timing constraints and sign-off")
``make sta CFG=<cfg>``                              timing of the laid-out units assembled, both
                                                    corners (after ``make pnr``)
``make gl``                                         gate-level checks of the synthesized
                                                    ``dashcam_lite`` netlist (``gl-models``,
                                                    ``gl-xcheck``, ``gl-test``; not in CI)
==================================================  ============================================

Build output goes to ``build/<user>/<cfg>/``. Simulator builds take their compiler jobs from
make's jobserver: ``make -j N`` never runs more than N compiler jobs, however many simulators it
builds; a single build without ``-j`` uses ``NPROC`` jobs (default: the cores). Every simulator
and unit testbench is built with Verilator's line and user coverage, so the CI runs are the
coverage runs. ``.ci/run`` runs ``make -j<cores> lint elab regress-build``, then ``make regress``,
``make coverage``, ``make formal`` and ``make mutants``, each part timed; ``make elab`` needs
``FLOW_HOME`` (the OpenROAD flow folder, for the ASAP7 Liberty files of the clock gate and the
RAM macros) and fails with a message when it is not set.

``make mutants`` builds, for its rows, only copies of the unit testbenches and of the
``dashcam_lite`` simulator (the regression's binaries are of the unfaulted tree and cannot serve
it), without line coverage and at the Makefile's C++ optimization of each binary, one build per
binary with every fault behind a run-time select; a run stops at the first line of its log that
decides it as failed; the rows shown equivalent run eqy instead (110 and 191 s of CPU).

CI time on two cores. CI must finish within 60 minutes on two cores; the aim is 30. The figures
to plan with are CPU times (user + sys): the 8-core hosts these figures come from ran other builds
beside them (load average 16 to 28), so wall times say nothing about two free cores, and a CPU
time taken under load is somewhat inflated (hyper-threads and caches shared). The
Makefile and the test runners append the CPU time of every step to ``build/<user>/cpu_times.txt``
(GNU time; ``.ci/run`` installs it): each lint, elab, verilation, C++ compile, test run, unit run
and ``make formal``; ``make mutants`` prints the CPU time of each of its builds, runs and proofs.
On two free cores the wall time is at least the sum divided by two, and at least the longest
chain of steps that must follow each other (the ``vision_main`` verilation, its compile, its
longest test).

The times of this revision's CI run (wall time by part, CPU time in all) and what remains over
the budget: README, "CI time" and known issues ("CI on two cores").

What each saving does, and what was measured and left as it was:

* Unit testbenches at ``-O0`` (``UNIT_O0`` in the Makefile; the others at ``OPT_SIM``). The
  ``rhm`` environment calls its module tasks and functions from one initial block per
  configuration; Verilator inlines every call and unrolls the loops over 32 banks, so the block
  becomes coroutines of 13,000 to 31,000 lines (42 MB of C++), which gcc compiles slowly at
  ``-O1``. At ``-O0`` the whole compile took 220 s; at ``-O1`` its first 14 of 42 objects took
  456 s under the same load (543 s for all of them in a CI run). Its seed runs 26.5 s instead of
  7.1 s, with the same log. ``init_train``: 112 s at ``-O0`` against 194 s at ``-O1`` in a CI
  run; each seed 3.2 s instead of 0.5 s, with the same log and coverage data file.
  Verilator cannot keep such tasks out of line (a module task that reads module variables:
  IMPURE; ``no_inline`` for tasks in a control file: unsupported in 5.052). ``-O0`` does not pay
  where the runs are long (``bank``, ``cmd_sched``, ``txn_sched`` and ``rob`` run 20 to 90 s at
  ``-O1`` and three to four times longer at ``-O0``), nor for the small testbenches, whose
  compile is mostly the precompiled header (``-O0`` here against ``-O1`` in a CI run):
  ``ecc_rmw`` 66 against 81 s, each seed 4.5 s instead of 0.6 s; ``wr_crc`` 57 against 65 s,
  7 s instead of 0.4 s; ``port_arb`` 48 against 51 s, 2 s instead of 0.5 s.
* ``make mutants``: the copies are built at the Makefile's optimization of each binary (at
  ``-O0`` the ``dashcam_lite`` simulator ran ``single_port_random`` seed 1 in 42.6 s of CPU
  against 8.5 s at ``-O1``, side by side; the ``bank``, ``cmd_sched`` and ``txn_sched`` copies'
  runs took 250, 87 and 278 s against 69, 19 and 87 s); a run stops at the first log line that
  decides it as failed (a failure line that the test's known-failure entry does not expect); a
  fault on a line that is one procedural assignment, outside every expression (``m31``), goes
  behind the select as a statement, so it shares the ``dashcam_lite`` copy instead of a build of
  its own; a row's test is the cheapest found that kills it, a ``dashcam_lite`` test where that
  spares a unit testbench's copy (m04, m07, m18, m27, m29: no copies of ``txn_sched``,
  ``ecc_scrub``, ``wr_crc`` and ``init_train``, about 730 s). The ``dashcam_lite`` copy builds
  in 491 to 562 s at ``-O1`` without line coverage; the whole table takes 1,615 s, of which the runs
  440 s (the rows' and 19 at select 0; a killed ``dashcam_lite`` row 0 to 13 s, a
  ``single_port_random`` hang to its
  watchdog 33 s). The unit copies were built without ccache, so each also compiled Verilator's
  runtime files, which ccache serves in ``.ci/run`` (``fifo_async``: 32 s here against 7 s in a
  CI run).
* The test list runs every ``vision_main`` row first and the ``dashcam_lite`` rows after them,
  so that a long ``vision_main`` run at the end of the list does not leave the second job idle.
  CPU time is unchanged.
* ``-O2`` on the ``vision_main`` simulator's per-cycle code was measured and not taken: the two
  groups of its C++ that hold the hottest functions (29 % of the ``smoke`` profile), compiled at
  ``-O2`` and linked with the others at ``-O1``, took 0.424 perf samples per sample of the
  unchanged code, against 0.412 at ``-O1`` (``smoke`` seed 1 under ``perf record``): no faster.
* ``--output-groups 16`` (Verilator concatenates the generated C++ files into about 16 per kind):
  every compiler run first loads the model's precompiled header (130 MB for ``dashcam_lite``),
  and most of the 434 to 538 files are small testbench classes. ``--verilate-jobs 2`` shortens
  the verilation's wall time, not its CPU. ccache (``.ci/run`` installs it; depend mode, cache in
  ``build/ci``) compiles Verilator's runtime files once for all builds.
* The lint stays a separate ``--lint-only`` pass: a ``-Wall`` simulator build elaborates under
  ``elb_tb_top``, and the testbench's hierarchical references into the design mark the signals
  they read as used, so it would not report a design signal that only the testbench reads.
  ``make elab`` reads the design with ``-D SYNTHESIS`` and ``--ignore-assertions``, the lint
  without, so the two share no parse. Coverage instrumentation stays in every regression build:
  the CI runs are the coverage runs.

What remains over the budget of 7,200 CPU seconds (60 minutes on two cores) is mostly the
simulation of the ``vision_main`` tests: their simulator runs about 520 core cycles per second of
CPU against about 4,000 for ``dashcam_lite``, and the design's evaluation dominates the profile,
spread over hundreds of functions (the largest, the sampling of the values that concurrent
assertions read, 11 %). Not measured: a ``vision_main`` simulator built with Verilator's own
``-O3`` or without ``--x-assign unique``, the unit testbenches ``age_matrix``, ``port_fw``,
``port_split``, ``ecc_scrub``, ``fifo_async``, ``safety_flt`` and ``safety_alert`` at ``-O0``,
and ``.ci/run`` pinned to two free cores.

Timing constraints and sign-off
-------------------------------

The block's constraints are ``syn/elb_ddrc.sdc``; a unit laid out on its own (``make pnr``) takes
``syn/elb_unit.sdc``. Both read their periods and port budgets from ``syn/elb_budget.tcl`` and
their crossing constraints from ``syn/elb_cdc.tcl``. Only functional mode is timed
(``test_mode`` at 0).

* Block ports: every input and output is delayed against its clock by 30 % of the period
  (maximum) and 0 ps (minimum): setup and hold are checked at every port. Inputs are driven by a
  ``BUFx2_ASAP7_75t_R``, outputs load 3.9 fF.
* Unit ports: a bit wired only to block ports (found in the synthesized netlist by
  ``syn/unit_block_ports.py``) takes the block's budget. A bit wired to another unit is cut at
  a time c within the period (``syn/unit_budget.tcl``, from the timing of the whole synthesized
  design at the slow corner, once per netlist): input delay c at the capturing unit, output delay
  T - c at the launching one (maximum), 0 ps (minimum), so the two units of a crossing are
  allowed one period together, and a path that passes through a unit without a flop (the safety
  monitor's command mux, the data buffers' read release into a port's R path) keeps the time
  between its two cuts. The cut shares the slack of the worst path through the bit between its
  two sides: each side first gets a quarter of it, at most 100 ps, for the wires and buffers its
  layout adds at the port, the rest in proportion to the side's delay; a negative slack fails
  both sides. A bit not timed in the whole design (a constant, a false path) takes half the
  period on each side. The assembled run (``make sta``) times every path whole.
* Resets: ``core_rst_n``, ``aresetn[p]`` and ``presetn`` reach only the asynchronous clear of
  their ``elb_rst_sync`` flops; the paths into every reset synchronizer are false (the clear may
  come at any time from any domain, the release is re-timed by the synchronizer). The release is
  timed: at a unit, ``rst_n`` (the output of ``u_core_rst_sync``) is a ``core_clk`` input with
  20 % of the period as maximum delay and 0 ps as minimum, and recovery and removal are checked at
  every flop it clears.
* Crossings (every exception with its reason in ``syn/elb_cdc.tcl``): between any two clocks,
  setup is bounded to 0 ps and hold is not checked, so a crossing outside the common cells fails.
  The paths that leave or enter a common cell are bounded, clock latency ignored: asynchronous
  FIFO storage to one read period; each FIFO's Gray pointers (with the binary pointer, which may
  share the top bit's flop), in both directions, to the smaller of the two periods (2,000 ps
  between ``aclk`` and ``core_clk``), so that a pointer stays Gray at the capturing flop;
  request/acknowledge levels and payloads, toggle and level synchronizer inputs to one period of
  the capturing clock.

Sign-off checks. ``make pnr CFG=<cfg>`` lays out each unit of ``syn/pnr_units.txt`` (one port for
all ports) and times the routed layout at the slow (WC) and the fast (BC) corner: setup, hold,
recovery and removal at each, and the delays of every port. ``syn/pnr_report.py`` fails a unit on
a missing report or section, a failing endpoint in any section, a port without a maximum and a
minimum delay, a router DRC violation or an unrouted net. A unit whose extracted netlist (its
ports pruned, below) is identical to the one of its finished layout keeps that layout and is timed anew with the budgets
of the new netlist (the unit SDC read again, clocks propagated); ``PNR_REUSE=0`` lays it out
again. ``make sta CFG=<cfg>`` (after
``make pnr``; ``syn/sta_assembled.sh``) reads the units' routed netlists and extracted parasitics
into the synthesized top level and times the whole block with ``syn/elb_ddrc.sdc`` at both
corners, with the same sections; a unit without a finished layout fails it. Limits of that run:
the top level is not laid out, so the nets between units and the top level's own cells have no
wire parasitics, and each unit's clock tree is built alone (the skew between units is the
difference of their tree latencies, reported); the layout of port 0 stands for every port.
``STA_SYNTH_UNITS=<names>`` takes the named units from the synthesized netlist instead, as a trial
of the script that always fails. ``make synth`` times setup at the slow corner before placement,
on data pins only (the reset nets are not yet buffered).

Unit ports. Every unit takes the whole configuration bus and wide status buses, many of whose
bits it does not use. ``syn/pnr_unit.sh`` cuts the unit's module from the synthesized netlist,
flattens a copy and, with ``syn/unit_prune.py``, finds the input bits that drive nothing (no cell
input and no output of the unit on their net) and the output bits tied to a constant (a constant
or a tie cell drives them); clock ports are kept. It takes those bits out of the unit module's
port list in the hierarchical netlist (a bus that keeps some of its bits becomes one port per
kept bit, ``<port>[<index>]``, which OpenSTA reads under the same name as the bus bit) and lists
them in ``removed.txt`` of the unit's work folder; the netlist as synthesized, with every port,
stays beside it (``elb_unit_<name>.full.v``). The die is sized by the remaining port bits, and the
unit SDC delays the remaining ports (the budgets of ``syn/unit_budget.tcl`` and the block ports of
``syn/unit_block_ports.py``, found on every port, are looked up by name). ``make sta`` connects
each laid-out unit by the ports of its routed netlist: a bus the layout lacks is connected bit by
bit, and the connections of the removed bits are dropped, so a top-level net that fed only
removed inputs has no pin there and a removed constant output drives nothing.

Run times. ``make pnr`` lays out ``PNR_JOBS`` units at a time (default 1), the largest first by
their cells in the synthesized netlist, each with ``NUM_CORES`` cores (default: the machine's
cores divided by ``PNR_JOBS``); each unit's log is ``build/<user>/<cfg>/pnr/<name>.log``. Mind the
memory: detailed routing of the largest units takes several GB each. ``make synth`` runs the
flow's synthesis script through ``syn/synth.tcl``, which maps the logic (the flow's abc command,
with its arguments) on ``ELB_ABC_JOBS`` modules at once, in separate Yosys processes
(``syn/abc_parallel.tcl``; default ``NUM_CORES``, 1 for the flow's single process). Yosys maps
each module of a hierarchical design on its own, from that module's gates only, so the mapping
is the same; only the names that Yosys numbers across the design differ. The modules are dealt
to the processes by their cell count, largest first; each process's log is
``1_2_yosys_abc_<k>.log`` beside the synthesis log, with the time of each module in
``1_2_yosys_abc_<k>.out``. The mapping cannot end before its largest module: at ``vision_main``
the transaction scheduler. ``syn/unit_synth.sh`` takes ``ELB_ABC_JOBS`` too.

Gate-level checks
-----------------

The smallest configuration's synthesized netlist passes one top-level test and, started from X in
Icarus Verilog, leaves reset with every control output known. The three targets take the netlist
that ``make synth CFG=dashcam_lite`` writes
(``build/<user>/dashcam_lite/flow/results/asap7/elb_ddrc_dashcam_lite/base/1_2_yosys.v``;
``GL_NETLIST=<file>`` overrides it, ``GL_CFG`` names the configuration). They never run
synthesis: a missing netlist, a missing ``FLOW_HOME`` or a missing Liberty file fails them. They
are not in CI, which has no synthesis output. Output goes to ``build/<user>/<cfg>/gl/``.

``make gl-models``
    The ASAP7 platform ships no Verilog models of its standard cells. ``syn/gl/gl_models.py``
    has Yosys read the slow-corner RVT Liberty files of the AO, OA, INVBUF, SIMPLE and SEQ
    libraries (``read_liberty`` without ``-lib``) and write functional models
    (``asap7_cells.v``, a generated file, never committed). It fails when the netlist uses a
    cell type without a model; the integrated clock gates (ICG) have none, as Yosys cannot model
    their Liberty function, so a netlist with an ICG fails here. Then it checks every
    sequential cell that has a model (flip-flops with and without asynchronous set and reset,
    negative-edge and scan flip-flops, latches) against its Liberty ``ff`` or ``latch`` group:
    a generated testbench (Icarus) drives each cell through clock edges, data values, clear,
    preset and both together, released in either order, and compares every output with the
    value computed from the group's ``next_state``, ``clocked_on``, ``clear``, ``preset``,
    ``clear_preset_var1``/``2``, ``enable`` and ``data_in`` and the output pin functions. A
    mismatch, or a cell sequence that misses one of these cases, fails the target.
    Last, it has Yosys read the same Liberty files (the same models), the netlist, flatten the
    unit modules and every cell instance into one module of gates and flops (``flatten``, then
    ``opt_clean -purge``, which removes only cells and wires that drive nothing) and write
    ``elb_ddrc_flat.v`` (generated, never committed), which both simulators below read. The
    hierarchical netlist has about 290,000 cell instances; Verilator's verilation of it stopped
    after 27 minutes, that of the flattened file ends in 904 s (figures below). Icarus gains
    nothing from it (below). ``make`` runs this again only when the netlist or the script is
    newer than the flattened file.

``make gl-xcheck``
    ``syn/gl/gl_xcheck.py`` generates an Icarus testbench from the top port list of the
    flattened netlist (``GL_XCHECK_SRC="<netlist> <models>"`` gives it the hierarchical netlist
    and ``asap7_cells.v`` instead, the form of its earlier runs).
    Every flop starts at X (no initial value anywhere); ``core_clk`` runs at 400 MHz, each
    ``aclk`` at 500 MHz, ``pclk`` at 100 MHz; every other input is held at its idle value (1 for
    an active-low name, else 0); ``core_rst_n``, ``aresetn`` and ``presetn`` are asserted for
    200 ns and released. From core cycle 64 to core cycle 256 after the release, every checked
    output is sampled at each falling ``core_clk`` edge and any X or Z bit fails the target;
    the values at cycle 256 are printed per output. Checked outputs, by rule: every output of
    the top except the payload fields that a valid, an enable or a chip select qualifies,
    i.e. names ending in ``id`` (not ``valid``), ``resp``, ``data``, ``last``, ``address``,
    ``bank``, ``bg``, ``mask``, ``parity_in`` or ``wakeup`` (AXI B and R payload, ``prdata``,
    DFI address, bank and write data, the low-power wakeup time). A new control output is
    checked without a change to the script.

``make gl-test TEST=smoke SEED=1``
    ``syn/gl/gl_test.sh`` builds the project's testbench (``dv/``, Verilator, with the flags of
    ``make test`` less line coverage, and C++ at ``-O0``: on the netlist the compile, not the
    run, takes the time) against the flattened netlist instead of ``rtl/``; of the RTL it reads
    only the packages, for the configuration. Verilator has no X: every flop of the netlist
    starts from a seeded random value (``+verilator+rand+reset+2``), so this run starts from a
    random state, not from X; the start from X is ``gl-xcheck``'s. The smoke test itself cannot
    run in Icarus Verilog 13, which stops at the configuration package (the named assignment
    pattern of ``ELB_CFG_VISION_MAIN`` in ``rtl/pkg/elb_pkg.sv``), before the testbench's
    classes, randomization and covergroups. The define ``ELB_GL`` leaves out the
    testbench's probes of RTL-internal signals, all in ``dv/tb/elb_tb_top.sv``: the fault
    coverage sampling (the safety status and the fault interrupt enables), the read-insertion
    log, the port arbiter's transfer log, the controller-event coverage, the race coverage and
    the ECC read-modify-write log and coverage. None of them checks an output; tests that read
    these logs cannot run on the netlist, ``smoke`` does not read them. The netlist has no
    ``CFG_NAME`` parameter: the testbench's override is not found there (Verilator
    ``PINNOTFOUND``, waived for this build). The target then runs the test and passes when it
    ends with its summary line and no failure.


Last run, on an earlier revision's ``dashcam_lite`` netlist (295,828 cell instances, 44,828 of
them flops; not run on this revision's: README, known issues), on an 8-core host running other
builds (load average about 33, so wall times are two to three times the CPU times):

* ``gl-models``: pass; 192 models, 71 cell types used, 13,736 self-check comparisons of 23
  sequential cells, 0 mismatches; flattened into 694,169 gate and flop cells in 353 s (6 min 8 s
  for the target, 3 min 19 s of CPU).
* ``gl-test TEST=smoke SEED=1 NPROC=1``: pass, 9 checks, the scoreboard compared 8 R beats (64
  bytes) and the write response; bring-up with training of every lane (128 write-leveling
  strobes, 1,024 MPR read words) on the netlist. Verilation 904 s (363 s of CPU), C++ build
  1,905 s with one compiler job, run 94 s; 48 min 23 s in all (17 min of CPU). Not in CI.
* ``gl-xcheck``: not completed on this netlist. The Icarus compile (``ivl``) of the flattened
  netlist was stopped unfinished after 76 minutes (49 minutes of CPU, 2.0 GB, its memory
  unchanged for the last hour), so the X check of the flattened netlist is open. Flattening shortens
  Verilator's build, not Icarus's: on the hierarchical netlist of two revisions earlier
  (``GL_XCHECK_SRC``) the compile took 1,882 s and the check passed (36 control outputs, 169 bits,
  known from core cycle 64 to 256 after the release of reset).
