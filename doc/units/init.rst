Init sequencer (``rtl/init/``)
==============================

``elb_init`` brings the DDR4 devices up after ``INIT_CTRL.START``: DFI initialization, the RESET_n
and CKE sequence with the programmed waits, mode-register programming of every populated rank in
the DDR4 order from the registers only, and ZQ long calibration. After ZQCL the unit runs the ECC
boot self-test of ``elb_ecc`` (``BIST_CTRL.EN``, ``doc/units/safety.rst``, "ECC boot self-test"),
then the three training steps of ``elb_init_train`` (write leveling, read gate, read data eye;
section "Training sequencer") on every populated rank in turn, unless ``INIT_CFG.SKIP_TRAINING`` =
1 or ``TRAIN_CTRL`` enables no step. ``done_o`` and ``train_done_o`` rise together once every
enabled step has passed on every lane of every populated rank (or training is skipped); a
training fault ends in ``ERROR``. A CA parity alert during training is handled by the safety
monitor's alert sequence, after which the training step in flight is repeated (section "CA parity
alert during training").

``dfi_init_complete`` has one detector, the safety monitor's ``INIT`` watchdog (``DFI_TMO_INIT``,
``doc/units/safety.rst``, "DFI handshake watchdogs"); this unit waits for it without a timer of its
own.

=======================  ======================================================================
module                   function
=======================  ======================================================================
``elb_init``             power-up sequence, MRS, ZQCL, self-test and training hand-over, the
                         maintenance port, timeouts
``elb_init_train``       training sequencer: the three sweeps, MR values of the training mode
                         changes, MPR reads, tap outputs, status, tap write-back
``elb_init_train_lane``  per-lane evaluator: MPR pattern compare, 0-to-1 edge search, first
                         passing window and its centre
``elb_init_tmo``         timeout counter of a timed wait (``INIT_TIMEOUT``: maintenance grants
                         and training waits), one in ``elb_init`` and one in
                         ``elb_init_train``
=======================  ======================================================================

.. contents::
   :local:

Interfaces
----------

As connected in ``rtl/top/elb_ddrc.sv`` (all in ``core_clk``):

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - function
   * - ``clk``, ``rst_n``
     - in
     - core clock and reset
   * - ``csr_i``
     - in
     - ``csr.init`` (waits, MR values, ranks, ``timeout_cycles``: ``INIT_TIMEOUT.VALUE``, the
       timeout of each maintenance grant and training wait in core cycles, 0 = no timeout),
       ``csr.tm.xpr``, ``csr.train``, ``csr.safety.retry_max`` (``REPLAY_CTRL.RETRY_MAX``)
   * - ``start_i``
     - in
     - one-cycle start pulse from the register block, issued after the timing set is committed
   * - ``busy_o``
     - out
     - sequence running (also in ``ABORT``)
   * - ``done_o``
     - out
     - sequence finished (level until the next start)
   * - ``train_done_o``
     - out
     - training finished: every enabled step passed on every lane, or training skipped; rises
       and falls with ``done_o`` (``done_o`` waits for training)
   * - ``ref_en_o``
     - out
     - to ``ref_en_i`` of ``elb_refresh``: the DRAM is initialized and owes refreshes; high from
       the cycle after the last ZQCL grant (states ``BIST``, ``TRAIN``, ``DONE``, and ``ABORT``
       entered from ``TRAIN``), low from the next start and in ``ERROR``
   * - ``ref_hold_o``
     - out
     - to ``ref_hold_i`` of ``elb_refresh``: ``ref_en_o`` and not ``done_o``, except while the
       training sequencer has a refresh window open: the refresh unit starts no operation
   * - ``ref_owed_i``, ``ref_busy_i``
     - in
     - ``ref_owed_o``, ``ref_busy_o`` of ``elb_refresh``: a normal or urgent refresh is owed (opens a window at the
       next tap boundary); an operation runs or may start (keeps the window open)
   * - ``dfi_init_start_o``
     - out
     - DFI ``dfi_init_start``
   * - ``dfi_init_complete_i``
     - in
     - DFI ``dfi_init_complete``
   * - ``ctl_reset_n_o``
     - out
     - DRAM RESET_n, to the DFI interface (``dfi_reset_n`` on all phases)
   * - ``ctl_cke_o[NR]``
     - out
     - CKE per rank, to the DFI interface (``dfi_cke`` on all phases)
   * - ``maint_valid_o``, ``maint_o``
     - out
     - maintenance command request (``elb_maint_req_t``: ``cmd``, ``cs``, ``bg``, ``ba``, ``a``),
       valid/ready: once raised, held with a stable payload until ready, also past a grant
       timeout (section "Errors and timeouts")
   * - ``maint_ready_i``
     - in
     - grant by the command scheduler (issues the next cycle)
   * - ``maint_stop_o[NR]``
     - out
     - stop ACT and column commands of the bank machines, per rank
   * - ``rank_closed_i[NR]``
     - in
     - ``rank_closed_o`` of the bank machines: every bank of the rank closed, precharge complete
       (the PREA of a second start)
   * - ``bist_start_o``
     - out
     - one-cycle start of the ECC boot self-test (``elb_ecc``)
   * - ``bist_done_i``, ``bist_fail_i``
     - in
     - self-test finished (level until the next start), mismatch found
   * - ``flt_init_o``
     - out
     - one-cycle fault pulse (class ``ELB_FLT_INIT``): a grant timeout, or a training fault
       (a lane, a training timeout, or an alert beyond the repeats)
   * - ``alert_i``
     - in
     - ``active`` of the safety monitor's alert sequencer (``REPLAY_STATUS.ACTIVE``): a CA parity
       alert is being handled, from the cycle after the alert is seen in the safety monitor's
       input register to the resume (section "CA parity alert during training")
   * - ``safety_stop_i``
     - in
     - ``safety_stop`` of the safety monitor: issue stopped after an uncorrectable CA parity error
   * - ``training_o``
     - out
     - to ``train_i`` of the safety monitor: the unit is in ``TRAIN`` (no bank open, devices
       possibly in write-leveling or MPR mode: the alert sequence sends no PREA)
   * - ``dfi_wrlvl_en_o[NL]``, ``dfi_wrlvl_strobe_o[NL]``, ``dfi_wrlvl_resp_i[NL]``,
       ``dfi_rdlvl_gate_en_o[NL]``, ``dfi_rdlvl_en_o[NL]``
     - out / in
     - DFI training signals of section "Training interface" (from ``elb_init_train``)
   * - ``phy_wrlvl_delay_o[NR][NL]``, ``phy_rdgate_delay_o[NR][NL]``,
       ``phy_rdeye_delay_o[NR][NL]``
     - out
     - delay taps per rank and lane (``ELB_TAP_W`` = 7 bits, registered): on the rank being
       trained the sweep value during its step, else the tap in use, ``csr.train.tap[r][l]``
       (``TRAIN_TAP[l][r]``)
   * - ``train_rd_valid_i``, ``train_rd_data_i``
     - in
     - a completed MPR read burst from the DFI read path (one-cycle pulse, the raw 8-beat burst,
       beat ``b`` at ``data[b*beat_w +: beat_w]``); it never reaches the ECC decoder
   * - ``sts_o``
     - out
     - ``elb_train_sts_t``: training step and rank, per-lane faults of each step, timeout,
       alert fail and repeats, eye edges per rank, training time, and the tap write-back
       (``tap_wr``, ``tap_rank``, ``tap``) into ``TRAIN_TAP``

Sequence
--------

.. list-table::
   :header-rows: 1

   * - state
     - outputs and exit
     - wait
   * - ``IDLE``
     - RESET_n and CKE as left (low after reset); waits for ``start_i``
     -  
   * - ``DFI_INIT``
     - RESET_n low, CKE low; ``dfi_init_start`` = 1 until ``dfi_init_complete`` is sampled high
       (at a second start: sampled high after it was sampled low in this state), then 0
     - none (the ``INIT`` watchdog)
   * - ``RESET_LOW``
     - RESET_n low, CKE low
     - reset_cycles
   * - ``CKE_WAIT``
     - RESET_n high, CKE low
     - cke_cycles
   * - ``XPR``
     - CKE high for the populated ranks (``csr.init.rank_en``)
     - ``tm.xpr``
   * - ``MRS``
     - per populated rank, in rank order, MRS to MR3, MR6, MR5, MR4, MR2, MR1, MR0: ``cmd`` = MRS, ``cs`` = that rank, ``{bg, ba}`` = MR number (``ba`` = n[1:0], ``bg[0]`` = n[2], ``bg[1]`` = 0), ``a`` = ``csr.init.mr[r][n]``
     - timeout per command
   * - ``ZQCL``
     - per populated rank: ``cmd`` = ZQCL, ``cs`` = that rank, ``a[10]`` = 1; then ``BIST`` when
       ``csr.safety.bist_en``, else ``TRAIN`` when training runs, else ``DONE``
     - timeout per command
   * - ``BIST``
     - ``bist_start_o`` pulse on entry; waits for ``bist_done_i`` (ignored in the cycle of the
       start pulse); ``TRAIN`` when training runs, else ``DONE``; or ``ERROR`` with
       ``bist_fail_i`` (no ``flt_init_o``: the self-test pulses ``BIST`` itself)
     - 64 cycles
   * - ``TRAIN``
     - training runs when ``csr.init.skip_training`` = 0 and ``csr.train`` enables a step; start
       pulse to ``elb_init_train`` on entry, its maintenance requests on this unit's port;
       ``DONE`` when it passes, ``ABORT`` (``flt_init_o``) on a training fault or timeout
     - per wait (section "Training sequencer")
   * - ``ABORT``
     - entered from ``MRS``, ``ZQCL`` or ``PREA`` at a grant timeout and from ``TRAIN`` at the
       training sequencer's fail; ``flt_init_o`` pulse in the cycle after the entry; ``busy_o`` =
       1. The request raised when the timeout expired (an MRS, a ZQCL, a PREA, or the training
       sequencer's
       held request) stays raised with its payload; no other command is requested. ``ERROR``
       in the cycle after its grant, or at once when no request is raised
     - the grant (no timeout)
   * - ``DONE``
     - ``done_o`` = 1, ``maint_stop_o`` = 0; ``start_i``: ``STOP``
     -  
   * - ``ERROR``
     - after ``ABORT`` or a failed self-test: ``busy_o`` = 0, ``done_o`` = 0, ``maint_stop_o``
       kept, no request raised; ``start_i``: ``STOP``
     -  
   * - ``STOP``
     - a start in ``DONE`` or ``ERROR`` (section "Second start"): ``busy_o`` = 1, ``done_o`` =
       0, ``ref_en_o`` = 0, ``maint_stop_o`` all ones, RESET_n and CKE unchanged, no request
       raised; then ``PREA`` if a populated rank has a bank not closed (``rank_closed_i`` low)
       and no PREA was sent since the start, else, once every populated rank is closed,
       ``DFI_INIT``
     - ``STOP_CYCLES`` - 1 (8 cycles)
   * - ``PREA``
     - second start: PREA (``a[10]`` = 1) to the populated ranks not closed on entry, held until
       its grant; then ``STOP``
     - timeout per command

Waits count core cycles: ``csr.init.reset_cycles`` (tINIT1, RESET_n low), ``csr.init.cke_cycles``
(tINIT3, RESET_n high to CKE high) and ``csr.tm.xpr`` (tXPR in core cycles, converted at the
commit that preceded ``start_i``). A wait of ``N`` lasts ``N + 1`` cycles (so 0 still advances).

Order of DFI initialization. The DFI specification has the PHY assert ``dfi_init_complete`` once it
is initialized and able to accept DFI commands, and the controller keep the DFI command interface
at its default values until then. The DRAM RESET_n and CKE reach the devices through the PHY, so
this unit runs the DFI handshake first, with RESET_n and CKE held low, and only then the DRAM
power-up sequence of the DDR4 standard (RESET_n low for tINIT1, RESET_n high, CKE high after tINIT3,
tXPR, MRS, ZQCL). The handshake used: ``dfi_init_start`` rises when the state is entered and stays
high until ``dfi_init_complete`` is sampled high; it falls in the next cycle. At the first start
after reset, a PHY whose ``dfi_init_complete`` is already high passes at once. At a second start
(below) the level still high is the previous run's: the PHY answers the new ``dfi_init_start`` by
lowering ``dfi_init_complete`` (within the DFI specification's tINIT_START) and raises it again
when it is initialized, so the handshake ends only on a ``dfi_init_complete`` sampled high after
it was sampled low in ``DFI_INIT`` (one flag, set on entering ``DFI_INIT`` from ``STOP``, cleared
by a low sample). Passing on the stale level would run RESET_n, CKE, tXPR and
the MRS commands while the PHY still initializes, with commands on DFI before
``dfi_init_complete``. This unit has no timer on the handshake: the one detector of a late
``dfi_init_complete`` is the safety monitor's ``INIT`` watchdog, which counts the cycles of
``dfi_init_start`` high with ``dfi_init_complete`` low at the DFI pins and, at ``DFI_TMO_INIT``
(reset 2^22 - 1 core cycles, the bound this unit's timeout gave before), pulses ``DFI_TIMEOUT``
once and sets ``WDOG_STATUS.INIT``. The sequence keeps waiting: a PHY that completes late
continues the bring-up (software sees the fault and may start again); one that never completes
keeps the unit in ``DFI_INIT`` until the next start or reset (a start while busy is ignored, so
software resets the core domain). A PHY that never lowers ``dfi_init_complete`` at a second start
is late in the same way.

MR order and values. The DDR4 standard's order MR3, MR6, MR5, MR4, MR2, MR1, MR0 is a constant table
of MR numbers; the value is always ``csr.init.mr[rank][n]`` (18 bits, A17..A0). No MR bit is
produced, forced or checked here. Address mirroring of odd ranks and registered-DIMM control words
are not supported.

Timing between commands: the unit issues the next command as soon as the previous one is
granted. The command scheduler enforces per rank tMRD between MRS, tMOD after the last MRS, and
tZQinit after ZQCL (``doc/units/cmd.rst``); this unit relies on it. Without self-test and training
``done_o`` rises in the cycle after the last ZQCL is granted; a command that follows (refresh,
traffic, the first training MRS) is held by the command scheduler until tZQinit has elapsed on
that rank. With training, ``done_o`` rises two cycles after the grant of the last training MRS,
and the command scheduler holds the next command for tMOD.

Ranks: only ranks with ``csr.init.rank_en[r]`` = 1 (masked to the configured ranks by the register
block) get CKE, MRS and ZQCL. With no rank enabled the sequence goes from ``XPR`` straight to
``DONE``.

``maint_stop_o`` is all ones from reset and from every start until ``DONE``, and in ``ERROR``; so no
traffic reaches the DRAM before it is initialized, and none during training. The power-state
manager acts only while ``done_o`` is high. The DRAM's refresh obligation starts at its ZQCL, so
the refresh unit counts owed refreshes from ``ref_en_o`` (the cycle after the last ZQCL grant),
not from ``done_o``; between ZQCL and ``DONE`` it is held (``ref_hold_o``) except in the training
sequencer's refresh windows (section "Refresh windows"), so that no REF falls into
write-leveling or MPR mode or between a command of the sequence and its successor. Without
training the hold lasts from the ZQCL to ``DONE`` (the self-test's 64 cycles at most).

Errors and timeouts
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - behaviour
   * - ``dfi_init_complete`` not high in time
     - no action of this unit: the safety monitor's ``INIT`` watchdog reports ``DFI_TIMEOUT``
       (``WDOG_STATUS.INIT``) at ``DFI_TMO_INIT``; the sequence waits on
   * - a maintenance command not granted in time
     - ``flt_init_o`` pulse, ``ABORT``: the command stays requested until its grant, then
       ``ERROR`` (below)
   * - training: an MRS or MPR read not granted in time
     - ``flt_init_o`` pulse, ``ABORT``; the training sequencer holds the request until its grant,
       then ``FAIL``; ``TRAIN_STATUS.TIMEOUT`` = 1 from the expiry, ``STEP`` = ``FAIL`` from the
       grant; ``ERROR`` after the grant
   * - training: the MPR read data not back in time, a refresh window or an alert sequence
       (with the burst of a read granted before or during it) not ended in time
     - ``flt_init_o`` pulse, ``ABORT`` and at once ``ERROR`` (no request raised);
       ``TRAIN_STATUS.TIMEOUT`` = 1 and ``STEP`` = ``FAIL``
   * - training: a CA parity alert
     - the step in flight is repeated after the alert sequence, at most
       ``REPLAY_CTRL.RETRY_MAX`` times per step and rank; one alert more, or an uncorrectable
       CA parity stop: ``flt_init_o`` pulse, ``ABORT``, then ``ERROR``; ``TRAIN_STATUS.ALERT`` = 1, ``STEP`` =
       ``FAIL``
   * - training: a lane fails a step
     - the step's exit MRS still issues, later steps are skipped; ``flt_init_o`` pulse,
       ``ABORT``, then ``ERROR``; ``TRAIN_STATUS`` shows the lanes of the step, ``STEP`` = ``FAIL``
   * - ``start_i`` while busy
     - ignored (the register block also drops it)
   * - ``start_i`` in ``DONE`` or ``ERROR``
     - runs the whole sequence again (below)

The timeout is the register field ``INIT_TIMEOUT.VALUE`` (``doc/registers.rst``), in core cycles,
reset value 2^22 - 1 (about 10.5 ms at 400 MHz), so firmware that leaves it alone gets that bound.
It times the maintenance grants and the training waits, never a DFI handshake. It is counted from
entering the state (the first MRS, the first ZQCL) or from the previous grant (every further
command): the timeout fires when the request is still ungranted ``VALUE`` cycles later (in the
cycle ``VALUE`` + 1 of the wait), and ``flt_init_o`` pulses in the next cycle. Each wait takes the value present at its
start; a write to the register during a wait acts from the next wait on. ``VALUE`` = 0 turns the
timeout off: a missing grant then waits until reset (a start while busy is ignored, and a
later write to the register does not end a wait already running). The command scheduler holds
each MRS grant for tMRD after the previous MRS and the ZQCL grant for tMOD after the last MRS
(``doc/units/cmd.rst``): a ``VALUE`` below those waits in core cycles times out a working
sequence.

The register reaches the sequencer as ``csr.init.timeout_cycles`` of ``elb_pkg::elb_csr_t``.

A timeout never withdraws a request. The maintenance port is a valid/ready handshake with the
AMBA AXI rule (AMBA AXI protocol specification, "Handshake process": once VALID is asserted it
stays asserted until the handshake), which the command scheduler checks on every source
(``doc/units/cmd.rst``, "Interfaces"): a request the scheduler may be granting in the very
cycle of the expiry cannot be taken back without a second handshake, and a grant cannot be undone.
The timeout is therefore a report: the fault pulse follows the expiry as before, the sequencer
requests nothing after the held command, the held command is issued when its grant comes, and the
sequence ends in ``ERROR`` after that grant. A command issued after its timeout is a legal DRAM
command (an MR value of the registers, a ZQCL, or a training mode change or MPR read); it can leave
a device in write-leveling or MPR mode, which the next start clears (RESET_n low). While the held
request waits the unit is in ``ABORT``, busy, and a start is ignored; a grant that never comes
keeps it there until reset, the fault having been reported at the expiry. With ``VALUE`` = 0
there is no expiry, so no ``ABORT``.

Training interface
------------------

This section fixes the contract between the training stages and the PHY; the PHY model of the
testbench and the training RTL are both written from it. Training uses a subset of the DFI training
interface (write leveling, read gate and read data-eye, all controller-evaluated) and a static
delay-tap port of the PHY with one set of taps per rank and lane. A lane is a byte lane of the
data bus, check byte included:
``NL`` = 9 in vision_main (72 bits), 5 in dashcam_lite (40 bits); lane ``l`` carries DQ bits
``8l+7 .. 8l`` of every beat.

.. list-table::
   :header-rows: 1

   * - signal (top level)
     - dir
     - meaning
   * - ``phy_wrlvl_delay[r][l]``, ``phy_rdgate_delay[r][l]``, ``phy_rdeye_delay[r][l]``
     - out
     - delay taps of rank ``r``, lane ``l``, 0 to 2^7 - 1, levels; the sweep drives those of the
       rank being trained during its step, the trained (or programmed) values otherwise. The
       PHY uses a changed tap at most ``T_SETTLE`` = 4 core cycles after the change.
   * - ``dfi_wrlvl_en[l]``
     - out
     - write-leveling mode of lane ``l`` (level, all lanes together)
   * - ``dfi_wrlvl_strobe[l]``
     - out
     - one-core-cycle pulse: the PHY sends one DQS pulse on lane ``l`` with the lane's write delay
   * - ``dfi_wrlvl_resp[l]``
     - in
     - the DQ feedback of that DQS pulse: the DRAM's sample of CK at the delayed DQS edge; valid
       from ``T_WLRESP`` = 16 core cycles after the strobe until the next strobe (level)
   * - ``dfi_rdlvl_gate_en[l]``
     - out
     - read-gate training mode of lane ``l`` (level)
   * - ``dfi_rdlvl_en[l]``
     - out
     - read data-eye training mode of lane ``l`` (level)

Rank selection. The PHY holds one delay set (write, gate and eye tap of every lane) per rank and
applies the set of the rank that the DFI command selects by its chip select (``dfi_cs_n`` low for
that rank on the command's phase):

* the write data and DQS of a WR or WRA go out with the write taps of the command's rank;
* the read burst of a RD or RDA (the training MPR reads included) is gated and sampled with the
  gate and eye taps of the command's rank;
* a ``dfi_wrlvl_strobe`` pulse goes out with the write taps of the rank in write-leveling mode,
  which is the rank of the last MRS to MR1 that set A7 (the controller puts one rank at a time
  into write-leveling mode, and only that rank answers on ``dfi_wrlvl_resp``).

No DFI signal other than the chip select names the rank; the taps of the ranks not being trained
stay at their ``TRAIN_TAP`` values while another rank is swept.

Sequence, after ZQCL and the ECC boot self-test, for each populated rank ``r`` in ascending order
(``csr.init.rank_en``), each step enabled by ``TRAIN_CTRL``: write leveling, read gate and read
eye of rank ``r``, every command of the steps (MRS, MPR reads) with the chip select of rank ``r``
and every sweep on the taps of rank ``r``; then the next rank. Between two taps of a sweep the controller
may leave the mode for a refresh window (section "Refresh windows"): training enables low, the
mode's exit MRS, REF commands, the mode's entry MRS again (write leveling: with tWLMRD before the
next strobe), then the sweep goes on with the next tap. The PHY sees no strobe and no MPR read
in the window; the contract is otherwise unchanged.

1. Write leveling. MRS MR1 with the value of its register and A7 (write-leveling enable) set, and
   A12 (Qoff) clear; ``dfi_wrlvl_en`` high on all lanes; for tap ``t`` = 0, 1, ... 127: drive
   ``phy_wrlvl_delay[r][l]`` = ``t`` on all lanes, wait at least ``T_SETTLE``, pulse
   ``dfi_wrlvl_strobe`` on all lanes, sample ``dfi_wrlvl_resp`` ``T_WLRESP`` cycles later. A lane's
   result is the first tap with response 1 that follows a tap with response 0 (the 0-to-1
   transition). ``dfi_wrlvl_en`` low, MRS MR1 with its register value.
2. Read gate. MRS MR3 with the value of its register and A2 (MPR operation) set, A1:A0 = 00 (page
   0), A12:A11 = 00 (serial read format); ``dfi_rdlvl_gate_en`` high; for each tap ``g``: drive
   ``phy_rdgate_delay[r][l]`` = ``g``, wait ``T_SETTLE``, issue one read (BL8, bank group 0, bank 0,
   column 0, through the command scheduler's maintenance port) and compare the returned burst on
   each lane with the MPR pattern. A lane's result is the first passing tap that follows a failing
   one. ``dfi_rdlvl_gate_en`` low.
3. Read data eye. Still in MPR mode; ``dfi_rdlvl_en`` high; for each tap ``e``: drive
   ``phy_rdeye_delay[r][l]`` = ``e``, wait, one MPR read, compare per lane. A lane's result is the
   centre of its first passing window, ``(first + last) >> 1``. ``dfi_rdlvl_en`` low, MRS MR3 with
   its register value.

MPR pattern: MPR page 0, register MPR0 at its DDR4 default ``0101_0101``; in the serial format
every DQ bit of every lane carries the same 8 bits in its 8 beats, beat ``k`` carrying bit
``7 - k``: beats 0, 2, 4, 6 are 0 and beats 1, 3, 5, 7 are 1 on every DQ line (the read of an MPR
bypasses ECC: the check byte lane is compared like any other).

A lane without a 0-to-1 transition (write leveling, read gate) or without a passing tap (read
eye) is a training fault: ``TRAIN_STATUS`` records the lane and the step, ``FAULT_STATUS.INIT``
is raised, and training-done does not rise; the ranks after the failing one are not trained.
Training-done rises only after every enabled step has passed on every lane of every populated
rank.

The PHY model's behaviour (the testbench, written from this section): each rank ``r`` and lane
``l`` has a seeded true write delay ``W[r][l]``, gate delay ``G[r][l]`` and eye centre ``E[r][l]``
in taps and a half-eye ``H[r][l]``, the ranks seeded differently; the taps in use for a command
are those of its rank (rank selection above). The write-leveling response of lane ``l`` is 1 when
``phy_wrlvl_delay[r][l] >= W[r][l]``, ``r`` the rank in write-leveling mode; an MPR read to rank
``r`` in gate-training mode returns the pattern on lane ``l`` when ``phy_rdgate_delay[r][l] >=
G[r][l]`` and zeros otherwise; in eye-training mode it returns the pattern when
``|phy_rdeye_delay[r][l] - E[r][l]| <= H[r][l]`` and its complement otherwise. Outside training a
lane whose taps for the command's rank are off (write tap not within one of ``W``, gate tap below
``G``, eye tap farther than ``H`` from ``E``) corrupts the data it carries. Training must land
within one tap of ``W``, ``G`` and ``E`` on every lane of every rank.

Training sequencer
------------------

``elb_init_train`` carries out the steps of section "Training interface" on every populated rank
(``ranks_i`` = ``csr.init.rank_en`` masked to the configured ranks, from ``elb_init``), rank after
rank in ascending order and on each rank one step after the other, every lane swept in parallel
with one tap value; ``rank`` below is the rank being trained (``rank_q``, one-hot; ``cs`` of every
training command and the index of the taps swept); the per-lane evaluators ``elb_init_train_lane`` judge each tap of
each lane. It starts on ``start_i`` (one cycle, in ``elb_init``'s ``TRAIN`` state) and ends with
``pass_o`` or ``fail_o`` (levels until the next start).

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - action
     - leaves
   * - ``IDLE``
     - taps from ``csr.train.tap``, training signals low
     - ``start_i``: ``rank`` = the lowest populated rank (none: ``PASS``), then the rank's first
       step: ``WL_ON`` when ``TRAIN_CTRL.WRLVL_EN``, else ``MPR_ON`` when ``RDGATE_EN`` or
       ``RDEYE_EN``, else ``PASS``
   * - ``WL_ON``
     - MRS MR1 = ``MR[rank][1]`` with A7 = 1, A12 = 0
     - grant: ``WL_WAIT``; timeout: held (below)
   * - ``WL_WAIT``
     - ``dfi_wrlvl_en`` = all ones from here to the last ``WL_RESP``; waits ``T_WLMRD_CYC`` =
       ceil(40 / R) + 2 cycles (tWLMRD = 40 nCK from the MRS at the pins to the first DQS
       pulse, plus the 2 cycles from grant to pins)
     - ``WL_TAP`` with tap 0
   * - ``WL_TAP``
     - ``phy_wrlvl_delay[l]`` = tap on every lane from the cycle of entry; waits ``T_SETTLE`` +
       1 = 5 cycles
     - ``WL_STROBE``
   * - ``WL_STROBE``
     - ``dfi_wrlvl_strobe`` = all ones for this one cycle
     - ``WL_RESP``
   * - ``WL_RESP``
     - waits until ``T_WLRESP`` = 16 cycles after the strobe; in that cycle every lane samples
       ``dfi_wrlvl_resp[l]``
     - tap 127: ``WL_OFF``; else ``WL_PAUSE`` when ``ref_owed_i``, else ``WL_TAP``, with tap + 1
   * - ``WL_OFF``
     - ``dfi_wrlvl_en`` low; MRS MR1 = ``MR[rank][1]``
     - grant: ``WL_END``; timeout: held (below)
   * - ``WL_END``
     - one cycle: every lane passed: ``tap_wr`` of the write taps (``TRAIN_TAP[l].WRLVL`` = the
       result); else the failing lanes into ``ERROR_LANES`` with ``WRLVL_FAIL``
     - fault: ``FAIL``; else ``MPR_ON`` when ``RDGATE_EN`` or ``RDEYE_EN``, else ``RANK_END``
   * - ``MPR_ON``
     - MRS MR3 = ``MR[rank][3]`` with A2 = 1, A1:A0 = 00, A12:A11 = 00
     - grant: ``RD_TAP`` with tap 0 of the gate step (``RDGATE_EN``) or of the eye step;
       timeout: held (below)
   * - ``RD_TAP``
     - gate step: ``dfi_rdlvl_gate_en`` all ones, ``phy_rdgate_delay[l]`` = tap; eye step:
       ``dfi_rdlvl_en`` all ones, ``phy_rdeye_delay[l]`` = tap; waits 5 cycles
     - ``RD_REQ``
   * - ``RD_REQ``
     - maintenance request ``cmd`` = RD, ``cs`` = rank, ``bg`` = 0, ``ba`` = 0 (MPR0), ``a`` = 0
       (column 0)
     - grant: ``RD_DATA``; timeout: held (below)
   * - ``RD_DATA``
     - waits for ``train_rd_valid_i``; in that cycle every lane compares its bytes with the MPR
       pattern
     - tap 127: ``RD_END``; else ``MPR_PAUSE`` when ``ref_owed_i``, else ``RD_TAP``, with tap + 1;
       timeout: ``FAIL``
   * - ``RD_END``
     - one cycle, training enables low: all lanes passed: ``tap_wr`` of the step's taps; else
       its failing lanes into ``ERROR_LANES`` with ``RDGATE_FAIL`` / ``RDEYE_FAIL``
     - gate step passed and ``RDEYE_EN``: ``RD_TAP`` of the eye step with tap 0; else ``MPR_OFF``
   * - ``MPR_OFF``
     - MRS MR3 = ``MR[rank][3]``
     - grant: ``FAIL`` when a step failed, else ``RANK_END``; timeout: held (below)
   * - ``WL_PAUSE``
     - training enables low; MRS MR1 = ``MR[rank][1]`` (write leveling off)
     - grant: ``REF_OPEN`` with CA parity on (``DFI_CTRL.PARITY_EN``), else ``REF_WIN``;
       timeout: held (below)
   * - ``MPR_PAUSE``
     - training enables low; MRS MR3 = ``MR[rank][3]`` (MPR mode off)
     - grant: ``REF_OPEN`` with CA parity on, else ``REF_WIN``; timeout: held (below)
   * - ``REF_OPEN``
     - training enables low, ``ref_win_o`` = 0; waits ``ALERT_WINDOW.VALUE`` + 4 cycles, by
       which an alert of the exit MRS is on ``alert_i`` (section "Refresh windows")
     - ``REF_WIN``
   * - ``REF_WIN``
     - ``ref_win_o`` = 1: the DRAM is in normal mode, the refresh unit issues what it owes
     - ``ref_busy_i`` low: ``REF_CLOSE`` with CA parity on; else ``WL_ON`` (from ``WL_PAUSE``) or
       ``MPR_ON`` (from ``MPR_PAUSE``), which resume the sweep at its next tap (no evaluator
       clear, same step); timeout: ``FAIL``
   * - ``REF_CLOSE``
     - training enables low, ``ref_win_o`` = 0; waits ``ALERT_WINDOW.VALUE`` cycles, so that the
       last REF of the window has left the alert window before the entry MRS issues
     - ``WL_ON`` or ``MPR_ON``, as from ``REF_WIN``
   * - ``RANK_END``
     - one cycle: the rank passed every enabled step
     - a higher populated rank: ``rank`` = the next one, its first step (as from ``IDLE``);
       else ``PASS``
   * - ``ALERT``
     - entered from every state between ``WL_ON`` and ``RANK_END`` when ``alert_i`` is high (a
       state with a raised maintenance request first waits for its grant, also when that grant
       comes after ``alert_i`` has fallen; ``WL_END`` and ``RD_END`` then write nothing back);
       training enables low, taps of every rank from ``csr.train.tap``; MPR read bursts
       arriving now are ignored; waits for ``alert_i`` low and, unless it ends in ``FAIL``, for
       the burst of an MPR read granted before or during the sequence
     - ``safety_stop_i``, or the step in flight already repeated ``csr.safety.retry_max`` times
       on this rank: ``FAIL`` (``TRAIN_STATUS.ALERT``); else the step in flight again from its
       start: ``WL_ON`` (write leveling) or ``MPR_ON`` (read gate or read eye), tap 0,
       evaluators cleared; timeout: ``FAIL``
   * - ``PASS``
     - ``pass_o`` = 1
     - ``start_i``
   * - ``FAIL``
     - ``fail_o`` = 1
     - ``start_i``

Timeout with a raised request ("held" above: ``WL_ON``, ``WL_OFF``, ``MPR_ON``, ``MPR_OFF``,
``RD_REQ``, ``WL_PAUSE``, ``MPR_PAUSE``). The request is not withdrawn (section "Errors and
timeouts"): at the expiry the sequencer keeps its state and request and sets its hold flag;
``fail_o`` and ``TRAIN_STATUS.TIMEOUT`` rise in the next cycle, and no sample, tap change, alert
entry or other transition follows. At the grant the command issues and the next state is
``FAIL``; ``elb_init`` waits for that grant in ``ABORT``. A timeout in ``RD_DATA``, ``REF_WIN``
or ``ALERT`` (no request raised) goes to ``FAIL`` at once; the burst of an MPR read still to
come then arrives in ``FAIL`` and is not sampled.

Mode-register values. No MR bit is produced here except the documented mode bits: the training
MRS values are ``csr.init.mr[rank][1]`` with A7 (write leveling) set and A12 (Qoff) cleared, and
``csr.init.mr[rank][3]`` with A2 (MPR operation) set and A1:A0 (MPR page), A12:A11 (MPR read
format) cleared; the exit MRS send the register values unchanged. ``{bg, ba}`` carry the MR
number as in ``MRS``. The command scheduler holds the first command after each MRS for tMOD (the
MPR reads included) and successive MRS for tMRD (``doc/units/cmd.rst``).

MPR read. The maintenance RD is the new maintenance command of the command scheduler
(``doc/units/cmd.rst``, "Maintenance constraints"): granted like REF (rank idle, tMOD after the
MRS), issued on the column phase of DFI, and its burst comes back from the DFI read path
(``doc/units/dfi.rst``, "Read path", training reads) on ``train_rd_valid_i``, not to the ECC
decoder or a port. The next MPR read is requested only after the burst of the previous one is
back, so reads are far apart (no tCCD, and the exit MRS follows the last burst). A lane passes a
read when all of its 8 beats carry the MPR pattern: byte 0x00 in beats 0, 2, 4, 6 and 0xFF in
beats 1, 3, 5, 7 (the check byte lane alike).

Evaluation per lane (``elb_init_train_lane``), cleared at the start of each sweep:

* write leveling and read gate (edge): ``prev`` = the previous tap's sample (none before tap 0);
  the result is the first tap with sample 1 whose previous sample is 0; no such tap: fault;
* read eye (window): the first passing tap opens the window (``first``), each following passing
  tap extends it (``last``), the first failing tap after it closes it; later windows are
  ignored; result ``(first + last) >> 1``; no passing tap: fault. ``TRAIN_EYE[l][r]`` shows
  ``first`` and ``last`` of rank ``r``'s last completed eye sweep (loaded in the sweep's
  ``RD_END``, pass or fail; cleared at every start).
  The status has ``ELB_MAX_LANES`` = 9 lanes; a lane at or above the configuration's lane count
  (5 to 8 in ``dashcam_lite``) is not trained and its ``TRAIN_EYE[l][r]`` reads 0, so software may
  read all nine without knowing the configuration.

Results. A step that passes on every lane writes its results into its field of
``TRAIN_TAP[l][r]``, ``r`` the rank trained (``sts_o.tap_wr`` one-hot per step,
``sts_o.tap_rank``, ``sts_o.tap[l]``: the register block loads the field in the next cycle,
ahead of a software write in the same cycle), so ``TRAIN_TAP[l][r]`` reads the trained taps and
the taps in use are always ``TRAIN_TAP[l][r]``. Outside its sweep every tap output of rank ``r``
is ``csr.train.tap[r][l]``: with ``INIT_CFG.SKIP_TRAINING`` = 1, or a step disabled in
``TRAIN_CTRL``, the programmed values are used unchanged (software programs them as an override,
before the start); software may also write ``TRAIN_TAP`` after training to override a trained
value. A step that fails writes nothing. The read steps of a rank run with the write tap just
trained on that rank.

Register layout of the results (``doc/registers.rst``, "Training"). Lane ``l`` of rank ``r``:
``TRAIN_TAP[l][r]`` at 0x2D0 + 4 l + 0xB00 r (rank 0 at 0x2D0 to 0x2F0, rank 1 at 0xDD0 to
0xDF0), ``TRAIN_EYE[l][r]`` at 0xD00 + 4 l + 0x80 r (rank 0 at 0xD00, rank 1 at 0xD80). Software
reads the results of rank ``r`` by reading the nine (five in dashcam_lite) registers of its
block; rank 0's offsets are those of a one-rank controller. ``TRAIN_STATUS`` and
``TRAIN_CYCLES`` are one per run, over all ranks.

Status (``TRAIN_STATUS``): ``STEP`` = 0 idle (never run since the last init start, or skipped),
1 write leveling, 2 read gate, 3 read eye, 4 pass, 5 fail; ``ERROR_LANES``: per lane, the lanes
that failed, in the step named by ``WRLVL_FAIL``, ``RDGATE_FAIL`` or ``RDEYE_FAIL`` (training
stops at the first failing step, so one step's lanes are recorded); ``TIMEOUT``: a training
wait timed out; ``ALERT``: the run failed on a CA parity alert (section "CA parity alert during
training"); ``RANK``: the rank being trained, after a failed run the failing rank
(``ERROR_LANES`` are lanes of that rank), 0 when idle or after a pass; ``REPEATS``: steps repeated
after an alert in the run, all ranks and steps, saturating at 15. All are cleared at every init
start and at ``start_i``. ``TRAIN_CYCLES`` holds the core cycles from ``start_i`` to ``pass_o``
or ``fail_o`` of the last run, every rank included.

Timeouts. The waits for an MRS grant, an MPR read grant, the MPR read data, the end of a
refresh window and the end of an alert sequence (``ALERT``) each time out after
``csr.init.timeout_cycles`` (``INIT_TIMEOUT.VALUE``, 0 = off) exactly like the other init waits:
the counter is loaded on entering the waiting state and expires when still waiting ``VALUE``
cycles later. The write-leveling response has no handshake (fixed ``T_WLRESP``).

Sweep length and training time. Each sweep covers taps 0 to 127 (2^``ELB_TAP_W``), always all
of them. In core cycles, with ``R`` the DFI ratio and ``D`` the MPR read round trip from the
grant of the maintenance RD to ``train_rd_valid_i`` (command scheduler 2 cycles to the pins, the
DFI read latency ``ceil((col_phase + rddata_en) / R)`` plus the PHY's ``tphy_rdlat`` and the
burst spread, and 1 cycle of the read path's output register):

* write leveling: ``128 * (5 + 1 + 16)`` = 2,816, plus ``T_WLMRD_CYC`` + 1 and two MRS grants;
* read gate and read eye: ``2 * 128 * (5 + 1 + D + 1)`` when every MPR read is granted at once,
  plus two MRS grants and tMOD before the first read;
* total for ``D`` = 11 (``vision_main`` with the reset DFI latencies and a PHY read latency of 2
  core cycles): about 2,830 + 4,860 = 7,700 core cycles (19 us). Nine tREFI (the DDR4 limit of
  postponed refreshes) are 35 us at tREFI = 3.9 us.
* measured on one rank before the per-rank training (``TRAIN_CYCLES``, ``make utest
  UTEST=init_train SEED=1``, whose maintenance-port model grants at once or after up to 3 cycles
  and applies no tMOD): 7,705 core cycles in ``vision_main`` with ``D`` = 12, 7,456 in
  ``dashcam_lite`` with ``D`` = 10.
* per rank: the ranks are trained one after the other, each with the whole of the above plus the
  ``RANK_END`` cycle, so a run takes the number of populated ranks times the time of one rank:
  about 15,400 core cycles (39 us) in ``vision_main`` with two ranks, about 7,500 in
  ``dashcam_lite`` (one rank). The ranks are not swept in parallel: write leveling puts one rank
  at a time into its mode, and the MPR reads of the read steps go to one rank each. The
  top-level figure is measured by ``make test CFG=vision_main TEST=smoke SEED=1`` (the bring-up
  time of section "Refresh windows": the second rank adds 7,504 core cycles) and by ``make test
  CFG=vision_main TEST=training SEED=1`` (``TRAIN_CYCLES``, and the test's count from the start to
  the training-done interrupt: 8,499 core cycles in dashcam_lite, one rank).

Refresh windows
~~~~~~~~~~~~~~~

The refresh unit counts owed refreshes from the ZQCL of init; during training it may start an
operation only in a window, ``REF_WIN``, which the sequencer opens where the DRAM is in normal
mode. At every tap boundary of a sweep (after the sample of a tap that is not the last) the
sequencer looks at ``ref_owed_i`` (some rank owes a normal or urgent refresh in the refresh
specification's terms). When it is high the sequencer leaves the mode with the mode's exit MRS
(MR1 or MR3 with its register value, training enables low), opens the window, and closes it when
``ref_busy_i`` is low (nothing owed, no operation running and none about to start: the refresh
unit issues what it owes, and a pull-in whose conditions already hold). It then re-enters the mode
with the same entry MRS as at the step's start and goes on with the next tap; the lane evaluators
keep their state. ``ref_owed_i`` low costs nothing: no window, no MRS. The command scheduler holds
tMOD after each MRS before the REF or the next MPR read, tRFC after each REF before the entry
MRS, and the write-leveling re-entry waits ``T_WLMRD_CYC`` before the next strobe. Between the
steps (write leveling to read gate, read gate to read eye) the DRAM passes through normal mode
but no window opens: the next tap boundary comes within a tap and the step change.

Windows with CA parity on. The alert sequence replays every MRS issued within the alert window
``W`` (``ALERT_WINDOW.VALUE``) before the alert and hands every REF issued within it back to the
refresh unit, which issues it again (safety specification, "Replay buffer", "Refresh
hand-back"). ALERT_n is shared by the ranks, and a rank whose device saw no parity error has
executed such a REF already: a REF of a window issued within ``W`` of a training MRS that meets a
parity error (the exit MRS before it, the entry MRS after it, both to the rank being trained,
while the REF may go to either rank) would be executed twice by that device, one refresh more
than the refresh unit counts; with the refresh unit's pull-ins after training, the device would then count a ninth
refresh in advance. So with ``DFI_CTRL.PARITY_EN`` = 1 the sequencer waits in ``REF_OPEN``
(``W`` + 4, so the window opens ``W`` + 6 cycles after the exit MRS's grant): an alert of that
MRS is on ``alert_i`` at the latest ``W`` + 4 cycles after its grant (2 cycles to the pins, ``W``
to the safety monitor's input register, at most 1 of qualification, 1 to ``alert_i``), so it
finds no REF issued (the sequencer goes to ``ALERT``, the refresh unit stays held). After the
window it waits in ``REF_CLOSE`` (``W``) before requesting the entry MRS (the last REF was
granted before the close), so that the MRS issues more than ``W`` cycles after the last REF on
the pins. Each window with CA parity on costs ``2 W + 6`` cycles more; without CA parity no alert
comes and both waits are skipped. Two REFs of one window to different ranks can still lie within
``W`` of each other; a parity error on the second makes the alert sequence hand the first back
(the safety specification's hand-back of REF commands, not a training matter).

Worst owed count during training. Let ``T_C`` be the longest time between two tap-boundary
checks, or from ``ref_en_o`` to the first check: the longest of one write-leveling tap (22
cycles), one read tap (``7 + D`` cycles plus the MPR read grant), a step change (the last tap,
two MRS grants, tMOD, the first tap) and the start (the self-test, at most 65 cycles, the
``WL_ON`` grant, ``T_WLMRD_CYC`` and the first tap). Let ``T_W`` be the time from the check to
the REF grant (the exit MRS grant, tMOD, the refresh unit's ``STOP`` and ``CMD``, about tMOD +
4 cycles; with CA parity on at least the ``W`` + 6 cycles to the end of ``REF_OPEN``). With no REF handed back during training (no alert on a REF; a hand-back can hold a normal refresh once more hand-backs than ``I`` are counted, refresh specification, "Refresh per rank"), a window closes with nothing owed, and a refresh that comes due is granted at most
``T_C + T_W`` later; so the owed count of the refresh unit during training never exceeds

``o_max = ceil((T_C + T_W) / tREFI)``,

which is 1 for every tREFI above ``T_C + T_W`` (in both configurations below 200 core cycles,
below 460 with CA parity on and the largest ``W`` of 255, against 1,560 core cycles for tREFI = 3.9 us at 400 MHz). As ``P`` >= 1, no interval expires
during training while the count is at the limit (no deadline fault), and the count stays far
from DDR4's 8; the device's own count may lead the unit's by the stagger of the rank's first interval
(``doc/units/refresh.rst``, "Interval start"), as after any initialization. Each window adds the
exit and entry MRS (two tMOD), the REF's tRFC and for write leveling ``T_WLMRD_CYC`` to the
training time, about once per tREFI. An alert sequence during training (below) lengthens one
``T_C`` by its duration (the safety specification's "Replay duration", a few hundred core
cycles), still below tREFI: with at most one alert per tREFI the bound stays 1. Measured bring-up (``make test TEST=smoke SEED=1``, training
with its windows): 11,829 core cycles in dashcam_lite, 12,185 in vision_main, against 11,493 and
11,893 before the windows; with every populated rank trained, 11,829 in dashcam_lite (one rank,
unchanged) and 19,689 in vision_main (two ranks: the second rank adds 7,504 core cycles, 19 us),
from the firmware model's first APB access to the training-done interrupt.

CA parity alert during training
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With CA parity on, an MRS or MPR read of training can hit a parity error: the device ignores it
and every command until ALERT_n rises, and pulls ALERT_n low. The safety monitor's alert sequence
handles it as for any alert (``doc/units/safety.rst``, "Replay sequence"): stop, wait for ALERT_n
high and an idle DFI interface, MRS of MR5 to clear the parity error status, replay of the
recorded REF and MRS commands of the alert window in their order (the training MRS among them,
so the device ends in the mode the sequencer had set), resume. While ``train_i`` (``training_o``
of this unit) is high the sequence sends no PREA: no bank is open during training (no ACT issues
between the ZQCL of init and ``DONE``), the device closes its pages itself at a parity error, and
a device in write-leveling mode accepts only MRS. The MPR reads are not recorded and not
replayed: the sequencer repeats the step instead.

The sequencer sees the sequence on ``alert_i`` (the alert sequencer's ``active``, high from the
cycle after the alert is in the safety monitor's input register until the resume). From the first
cycle of ``alert_i`` in a state between ``WL_ON`` and ``RANK_END`` it takes no further sample:
a state that has raised a maintenance request holds it until its grant (valid/ready; the safety
monitor shows a request raised before the alert to the command scheduler until granted and holds
back new ones), then goes to ``ALERT``; every other state goes there at once. The sequencer keeps
the alert (a flag) until that grant: a request raised just before the alert, and not yet shown
by the safety monitor, is granted only at the resume, when ``alert_i`` has already fallen, and the
step is repeated all the same. ``ALERT`` ends only once the burst of an MPR read granted before
or during the sequence is back (a flag from the read's grant to its burst; the PHY returns a
burst for every read, one the device ignored included), so that no such burst is taken for a read
of the repeated step. The MPR read data
of a read the device ignored reaches the DFI read path at least 4 cycles after the alert is seen
(read latency ``AL + CL + PL`` exceeds ``PL + tPAR_ALERT_ON``; the safety specification, "Read data
inside the window"), so no such burst is evaluated; bursts that arrive in ``ALERT`` are dropped.

The step in flight is the step of the state the alert came in: write leveling for ``WL_ON`` to
``WL_END`` and ``WL_PAUSE``; read gate or read eye (by the step flag) for ``MPR_ON`` to
``MPR_OFF`` and ``MPR_PAUSE``; for ``REF_OPEN``, ``REF_WIN`` and ``REF_CLOSE`` the step that opened
the window; for ``RANK_END``
the rank's last enabled step. When ``ALERT`` ends the sequencer repeats that step from its
start (entry MRS, tap 0, evaluators cleared; a read step re-enters MPR mode with ``MPR_ON``) on the
same rank, with the results of the steps before it kept. Each step of each rank is repeated at
most ``csr.safety.retry_max`` times (``REPLAY_CTRL.RETRY_MAX``, reset 3; the count restarts at
every new step); an alert when the count is reached ends training in ``FAIL`` with
``TRAIN_STATUS.ALERT`` = 1 and ``RANK`` and ``STEP`` = fail, and ``flt_init_o`` pulses (class
``INIT``). If the alert sequence ends in its uncorrectable path (an alert during its own last
replay, ALERT_n low beyond ``ALERT_TIMEOUT``, ``REPLAY_CTRL.EN`` = 0), ``safety_stop_i`` is high
when ``alert_i`` falls and training ends the same way (``CA_PAR_UE`` reports the cause, ``INIT``
that initialization did not complete). ``CA_PAR_CE`` of a successful sequence is reported by the
safety monitor as for any alert. An alert seen after ``PASS`` (for the last exit MRS) is handled by
the alert sequence alone, which replays that MRS.

Cost: one repeated step costs the alert sequence (about ``tPAR_ALERT_PW`` plus the drain, the MR5
writes and the replayed MRS; safety specification, "Replay duration") and the step's own time
from its start (at most about 2,900 core cycles for write leveling and 2,500 for a read step in
``vision_main``).

Implementation
~~~~~~~~~~~~~~

One state register, a one-hot rank register, a 7-bit tap counter shared by the sweeps, a step
flag (gate or eye), a 2-bit repeat counter of the step in flight and a 4-bit repeat count of the
run, a 9-bit wait counter (up to ``W`` + 4), an alert-pending and a read-outstanding flag, a
timeout counter (``elb_init_tmo``, the init unit's reload rule), and
a 24-bit cycle counter; per lane an evaluator with a 7-bit result, ``first``, ``last`` and three
flags; per rank and lane the registered tap outputs and the latched eye edges (``TRAIN_EYE``).
The MPR compare is one 8-bit equality per beat and lane on the registered burst of the read
path. All outputs are registered except ``maint_o`` (decoded from the state and stable while
requested); the tap outputs and training enables are registered from the next state, so a tap
changes on the pins in the cycle its state is entered. ``elb_init`` multiplexes the sequencer's
requests onto its maintenance port in ``TRAIN``.

Assertions: maintenance request held and stable until granted (a timeout included),
``cs`` one-hot; ``fail_o`` high while a timed-out request is held; ``start_i`` only
in ``IDLE``, ``PASS`` or ``FAIL``; ``dfi_wrlvl_strobe`` only with ``dfi_wrlvl_en``; at most one of
the three training enables high; ``train_rd_valid_i`` only with an MPR read outstanding, and
one outstanding in ``RD_DATA``; a step repeated with no burst still to come; an alert seen during
a held request followed by ``ALERT`` at its grant; ``tap_wr`` at most one step; ``pass_o`` and
``fail_o`` never together; the swept taps only on the rank being trained; no sample taken in
``ALERT``.

Second start
------------

A start in ``DONE`` or ``ERROR`` re-runs the complete sequence: ``done_o``, ``train_done_o`` and
``ref_en_o`` fall and ``maint_stop_o`` rises in the cycle after the start, and the sequencer waits
in ``STOP`` for ``STOP_CYCLES`` (8) core cycles with RESET_n and CKE unchanged. A refresh or
power-state command granted in the start cycle or the next (the last grants those units can get:
their requests fall with ``ref_en_o`` and ``done_o``) reaches the DFI pins two cycles after its
grant (command scheduler specification, "Timing model"), so it is on the pins before RESET_n
falls. If a populated rank then has a bank that the bank machines do not know closed
(``rank_closed_i`` low), the sequencer requests PREA to those ranks (``PREA`` state, held until
its grant; the command scheduler enforces tRAS, tRTP and write recovery; a grant timeout ends in
``ABORT``) and waits in ``STOP`` again, also until every populated rank is closed: the bank
machines and the transaction scheduler have seen the PREA (all banks closed, row-hit bits
cleared) before RESET_n falls. Then RESET_n and CKE go low (the DRAM contents are lost) and the
DFI handshake repeats, waiting for ``dfi_init_complete`` to fall and rise again (above).

A start requires that no ACT or column command is in flight when RESET_n falls: software stops
the traffic first, normally to the quiesced state (ports disabled, ``STATUS.QUIESCED`` = 1;
``doc/registers.rst``). After an uncorrectable stop the channel cannot quiesce (issue is
stopped with requests queued): software disables the ports and starts at once, without a timing
apply, and the requests queued at the stop issue after the new init (a partial write among them
whose read-modify-write read was lost at the stop with no fill taken requests it again, and that
read issues with them: ``doc/units/txn.rst``, "Read-modify-write").

The other units at a second start:

* refresh unit: counts only while ``ref_en_o`` is high; a request not yet granted is withdrawn in
  the cycle ``ref_en_o`` falls (``doc/units/refresh.rst``);
* power-state manager: a rank takes part only while ``done_o`` is high and ``busy_o`` low; a rank
  in power-down or self-refresh then requests its exit (PDX, SRX: CKE changes only, no command
  with CS_n low, and CKE stays low anyway through ``ctl_cke`` until ``XPR``). A PREA, PDE or SRE
  that its maintenance port has already taken stays requested until granted and is not held off
  by ``maint_stop_o``; ``STATUS.QUIESCED`` = 1 excludes such a request (``doc/units/power.rst``);
* safety monitor: a stop after an uncorrectable fault ends with the start pulse (its sequencer
  returns to idle, issue is no longer stopped, the refresh unit's and the power unit's requests
  are shown to the command scheduler again); its replay sequence requests nothing outside an
  alert; its ``INIT`` watchdog times the DFI handshake of the new start;
* command scheduler and bank machines: ``maint_stop_o`` stops ACT and column commands; a
  bank-machine PRE stays allowed until the PREA above. The bank machines keep their bank
  states, which the PREA leaves all closed; the requests still queued in the pools then open
  their rows again after ``done_o``.

The register block applies the shadowed timing set before the start pulse.

Implementation
--------------

One state register (enum), a rank index, an MR-order index, one 24-bit down counter shared by the
waits, and a 24-bit timeout down counter with an enable flag (``elb_init_tmo``), loaded from
``csr.init.timeout_cycles`` at every state change and every grant (the timeout is the counter at
zero with the flag set; a zero-detect, no magnitude compare); next-state, counter and output logic
in separate blocks. All outputs are registered except ``maint_o``, which is decoded from the
registered state, rank and MR index, or is the training sequencer's request in ``TRAIN`` (and is
stable while ``maint_valid_o`` is high). Latency from ``start_i`` to ``dfi_init_start_o``: 1
cycle.

Assertions: the maintenance request is held with a stable payload until granted, a grant timeout
included; ``maint_o.cs`` is
one-hot; ``start_i`` is a pulse; ``flt_init_o`` is a pulse; ``done_o`` and ``busy_o`` are never both high;
``dfi_init_start_o`` is low outside ``DFI_INIT``; ``ABORT`` is entered only on an expired grant
timeout or the training sequencer's fail, ``ERROR`` only from ``ABORT`` (after the held grant, or
with no request) or on a failed self-test (never from ``DFI_INIT``); a wait started with ``csr.init.timeout_cycles``
= 0 never times out.
