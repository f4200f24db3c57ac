Refresh and ZQ unit (``rtl/refresh/``)
======================================

``elb_refresh`` keeps every populated rank refreshed, schedules periodic ZQ short calibration,
opens DFI controller-update windows and answers PHY update requests. It is a maintenance source of
the command scheduler (index ``ELB_MAINT_REFRESH``). The command scheduler enforces tRFC, tRP,
tZQCS and the PREA rules after the commands this unit requests (``doc/units/cmd.rst``); this unit
decides when and to which rank they go.

.. contents::
   :local:

Modules
-------

========================  ==========================================================================
module                    function
========================  ==========================================================================
``elb_refresh``           unit top: per-rank instances, the maintenance sequencer (one operation at
                          a time), the stop and block outputs, the status
``elb_refresh_rank``      one per rank: tREFI interval timer, owed count, ZQCS timer, urgency,
                          pull-in and deadline flags, the three event counters
``elb_refresh_upd``       DFI controller-update interval and handshake, PHY update handshake (their
                          timeouts are the safety monitor's watchdogs)
========================  ==========================================================================

Interfaces
----------

Ports of ``elb_refresh`` (``core_clk``), with the nets of ``rtl/top/elb_ddrc.sv``:

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - connects to / function
   * - ``clk``, ``rst_n``, ``csr_i``
     - in
     - core clock, reset, ``csr`` (reads ``maint``, ``tm.refi``, ``init.rank_en``)
   * - ``init_done_i``
     - in
     - ``init_done`` of ``elb_init``: controller-update windows and PHY update requests run only
       while it is high
   * - ``ref_en_i``
     - in
     - ``ref_en_o`` of ``elb_init``: the DRAM is initialized (from the cycle after the last ZQCL
       grant of init); refresh and ZQCS count and issue only while it is high
   * - ``ref_hold_i``
     - in
     - ``ref_hold_o`` of ``elb_init``: between ZQCL and init done, outside a training refresh
       window: the sequencer starts no operation (the counts keep running)
   * - ``ref_owed_o``
     - out
     - to ``elb_init``: a populated rank not in self-refresh owes a refresh (``o`` >= 1); the
       training sequencer opens a window at its next tap boundary
   * - ``ref_busy_o``
     - out
     - to ``elb_init``: the sequencer is not in ``IDLE``, or a refresh, ZQCS or pull-in is owed or
       allowed (an operation would start); the training sequencer keeps the window open
   * - ``cnt_clr_i``
     - in
     - ``cnt_clr`` of the register block: clears the event counters
   * - ``maint_valid_o``, ``maint_o``
     - out
     - ``maint_valid[ELB_MAINT_REFRESH]``, ``maint_req[...]``: PREA, REF, ZQCS (``elb_maint_req_t``)
   * - ``maint_ready_i``
     - in
     - ``maint_ready[ELB_MAINT_REFRESH]`` (grant)
   * - ``maint_stop_o[NR]``
     - out
     - ``maint_stop[ELB_MAINT_REFRESH]``: no ACT and no column command to the rank
   * - ``act_block_o[NR]``
     - out
     - no new ACT to the rank (the sequencer's operation for it is past the drain wait); column
       commands to open rows may continue (``act_block_i`` of the command scheduler)
   * - ``rank_idle_i[NR]``
     - in
     - ``rank_closed_o`` of the bank machines (all banks closed, precharge complete; unlike
       ``rank_idle_o`` it does not wait for the stopped banks to stop requesting)
   * - ``txn_empty_i``
     - in
     - ``txn_empty``: both pools empty (pull-in condition)
   * - ``col_issue_i``
     - in
     - ``col_issue`` of the command scheduler: column commands, per rank, for the quiet test
   * - ``drain_run_i``
     - in
     - ``drain_o`` of ``elb_txn_sched``: the transaction scheduler is in its write-drain state
   * - ``drain_req_o``
     - out
     - to ``drain_req_i`` of ``elb_txn_sched`` (ORed with the power manager's): drain writes now
   * - ``rank_sr_i[NR]``
     - in
     - rank in self-refresh (``elb_power``): the unit issues nothing to it
   * - ``ref_back_i[NR]``
     - in
     - ``ref_back_o`` of ``elb_safety``: one pulse per REF granted to rank *r* that its device
       may have ignored (a CA parity alert; safety monitor specification, "Refresh hand-back"):
       the refresh is owed again
   * - ``seq_i``
     - in
     - the safety monitor's alert sequence runs (``pwr_wake_o`` of ``elb_safety``): only urgent
       refreshes and PHY updates start (section "Operation sequencer")
   * - ``ref_due_o[NR]``
     - out
     - a refresh or ZQCS is owed for the rank, an operation of this unit is in progress for it, or
       an update window is opening or open: the power manager wakes the rank from power-down and
       does not enter a power state on it
   * - ``dfi_idle_i``
     - in
     - ``dfi_idle`` of the DFI interface: no data in flight, no column command issued
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - out / in
     - DFI controller update
   * - ``dfi_phyupd_req``, ``dfi_phyupd_ack``
     - in / out
     - DFI PHY update (the request's type is read by the safety monitor's watchdog only)
   * - ``flt_ref_deadline_o``
     - out
     - one-cycle pulse: a device interval expired while the device's count was at the limit (fault class
       ``REF_DEADLINE`` of the safety monitor)
   * - ``sts_o``
     - out
     - ``sts.refresh`` (``elb_ref_sts_t``): counters, owed counts, flags
   * - ``refi_tick_o[NR]``
     - out
     - one-cycle pulse at every interval expiry of rank *r* (the window time base of
       ``elb_rhm``)
   * - ``xref_req_i[NR]``
     - in
     - ``xref_req_o`` of ``elb_rhm``: an extra REF is requested for rank *r* (level, held until
       ``xref_done_o[r]``)
   * - ``xref_done_o[NR]``
     - out
     - one-cycle pulse in the grant cycle of an extra REF to rank *r*

Registers
---------

All values are core cycles unless stated; the fields are in ``doc/registers_table.rst``.

============================  =============================================================
field                         use
============================  =============================================================
``REF_CTRL.EN``               periodic refresh on (``csr.maint.ref_en``)
``REF_CTRL.POSTPONE``         ``P``: refreshes that may be owed before one is forced (<= 8)
``REF_CTRL.PULLIN``           ``I``: refreshes that may be issued ahead (<= 8)
``T_REFI``                    tREFI (nCK; converted, ``csr.tm.refi``)
``ZQCS_INTERVAL``             ZQCS interval per rank, 0 = off
``CTRLUPD_INTERVAL``          controller-update interval, 0 = off
``REF_PULLIN_IDLE``           idle time (rank idle, pools empty) before a pull-in, 0 = no pull-in
``CTRLUPD_TIME.MIN``,         tctrlupd_min and tctrlupd_max: the request is held at least MIN
``CTRLUPD_TIME.MAX``          cycles and falls at MAX at the latest
``PHYUPD_RESP``               tphyupd_resp: bound from ``dfi_phyupd_req`` to ``dfi_phyupd_ack``
                              (read by the safety monitor's ``PHYUPD`` watchdog only)
``PHYUPD_MAX[t]``             tphyupd_type\ *t*: bound on a PHY update of type *t* (request
                              held after the acknowledge), 0 = no bound (read by the safety
                              monitor's ``PHYUPD_HOLD`` watchdog only)
``REF_CNT[r]``,               REFs issued to rank ``r`` less those handed back (``ref_back_i``),
``REF_POSTPONE_CNT[r]``,      refreshes postponed (a device interval expired
``REF_PULLIN_CNT[r]``         while a refresh was already owed), refreshes pulled in (issued with
                              nothing owed to the device); 32 bits, saturating, cleared by
                              ``CNT_CTRL`` (section "Refresh per rank")
``REF_STATUS``                owed count per rank (signed), deadline flags, ZQCS owed flags
``UPD_CNT``                   controller-update windows and PHY updates completed (16 bits each,
                              saturating, cleared by ``CNT_CTRL``)
============================  =============================================================

Refresh per rank
----------------

Each populated rank (``csr.init.rank_en``) has an interval counter and a signed owed count ``o``
(-8 to +15). While ``ref_en_i`` and ``csr.maint.ref_en`` are high and the rank is not in
self-refresh, the counter runs; every expiry adds 1 to ``o``; every REF granted to the rank
subtracts 1; every REF handed back by the safety monitor (``ref_back_i[r]``: the REF met a CA
parity error or followed the erroneous command within the alert window, so its device may have
ignored it) adds 1 again, so the rank's flags below, ``REF_STATUS`` and the alert sequence's
refresh window see the refresh as owed. The device's count ``d`` is the same count on the
device's intervals, which end ``s`` = ``r * (refi >> log2(NR))`` cycles before the rank's own
(below): ``d`` = ``o`` + 1 from the cycle after a device expiry to the rank's expiry, ``d`` = ``o``
otherwise. A hand-back is uncertain (the safety monitor cannot tell an ignored REF from one
executed before the erroneous command or by a rank that saw no error); ``u`` counts them (0 to
15, saturating) from the start of the count, and only a hold (self-refresh, refresh off, a new
initialization) clears it; no register shows it. With ``P`` = max(1, ``csr.maint.ref_postpone``) and ``I`` = ``csr.maint.ref_pullin``
(the register block limits both to 8):

* **normal** refresh owed: ``o`` >= 1 and ``o`` > ``u`` - ``I``.
* **urgent** refresh: ``d`` >= ``P``, or the first refresh after self-refresh exit.
* **pull-in** allowed: ``o`` <= 0, ``o`` > ``u`` - ``I``, the rank idle (``rank_idle_i``) and the
  pools empty (``txn_empty_i``) without a break for ``REF_PULLIN_IDLE`` cycles.
* Deadline flag (``REF_STATUS``) of rank ``r`` = ``d`` >= ``P`` (the refresh at the limit is not
  yet issued; legal, no fault).
* A device expiry while ``d`` >= ``P`` (the count would pass the limit; with ``P`` = 8 the DDR4 rule
  of at most 8 postponed refreshes is broken) pulses ``flt_ref_deadline_o`` (fault class
  ``ELB_FLT_REF_DEADLINE``); ``o`` saturates at +15.
* Uncertain hand-backs: the device has executed between none and ``u`` of them, so it is up to
  ``u`` refreshes further ahead than ``d``; the ``u`` - ``I`` floor keeps it within ``I`` pulled in
  for every ``u`` up to ``P`` + ``I`` - 1. An urgent refresh is granted at any ``u``: from ``u`` =
  ``P`` + ``I`` on the rank gets only urgent refreshes, and the pull-in bound no longer holds,
  until a hold clears ``u``.
* Postponed counter: +1 at every device expiry while ``d`` >= 1 already. Pull-in counter: +1 at
  every REF granted with ``d`` <= 0 (so with ``P`` = 1 a staggered rank's urgent refresh at its
  device expiry counts as neither). Issued counter: +1 at every REF granted, -1 at every REF
  handed back (never below 0; not once saturated). ``REF_STATUS`` shows ``o``, so its deadline
  flag can be set with ``o`` = ``P`` - 1.

Interval start and stagger. The counters start when ``ref_en_i`` rises, in the cycle after the
grant of the last ZQCL of init, where the DRAM's refresh obligation starts (or when
``csr.maint.ref_en`` is set); training follows, with refresh windows (below).
Rank ``r``'s first interval is ``refi + s`` cycles long, ``s`` = ``r * (refi >> log2(NR))``, every
later one ``refi`` cycles: the ranks' normal refreshes come due half an interval apart and never
together. The rank's count ``o`` so lags the device's by ``s``, never leads it (pull-ins and
normal refreshes are taken on ``o``), while urgency, the deadline flag, the fault and the
counters are taken on ``d``, the device's count; ``s`` is taken at each load of the interval
timer, so every interval of the rank holds one device expiry, also across a timing apply. The
ranks' device intervals end together, so their urgent refreshes come due together (lowest rank
first). An urgent refresh of every rank has one interval, minus one cycle (the flag is registered)
and the two cycles from the ZQCL grant to the pins, before the device's ninth postponed refresh
would be due. A REF
that its device ignored is owed again from its hand-back, within the alert sequence that its
alert starts; what an urgent refresh waits for under alerts, a REF ignored and issued again
included, is bounded in the safety monitor specification, "Refresh window".

During training. Between ZQCL and init done ``ref_hold_i`` is high except in the training
sequencer's refresh windows (``doc/units/init.rst``, "Refresh windows"): in ``IDLE`` the sequencer
starts no operation while it is high, and it sees no traffic (pools empty, every bank closed, so
a normal refresh passes ``RUN_WAIT`` and ``FLUSH`` at once). ``ref_owed_o`` asks for a window,
``ref_busy_o`` keeps it open; both come from registers, and ``ref_busy_o`` includes every choice
that ``IDLE`` could make in the cycle, so an operation never starts in the cycle the window
closes. The init unit's specification gives the worst owed count during training,
``ceil((T_C + T_W) / tREFI)``: 1 in both configurations, with no hand-back during training
(each one can hold a normal refresh one interval longer once ``u`` > ``I``). A new
``csr.tm.refi`` (timing apply) takes effect at the next expiry; ``csr.tm.refi`` = 0 stops both
timers, a device expiry not yet followed by the rank's is then counted in ``o``, and the timers
start again with the first interval when it returns.

Self-refresh. While ``rank_sr_i[r]`` is high the device refreshes itself: the rank's interval
counter and ZQCS counter are held at their start, ``o`` is held at 0 and nothing is issued to the
rank. When ``rank_sr_i[r]`` falls, the interval restarts, ``o`` = 0, and one urgent refresh (counted
as issued, not as pulled in; it leaves ``o`` = -1, one ahead of the device, whatever ``I``) is
issued to the rank before the unit issues anything else. A
hand-back while the rank is in self-refresh (or while refresh is off or held by a new
initialization) is dropped: the device refreshes itself, and the count starts anew; a hand-back of
the refresh after the exit makes it owed as a normal one (``o`` = 1).

ZQ short calibration
--------------------

Per rank a counter of ``csr.maint.zqcs_interval`` cycles (0 = off), running like the interval
counter from ``ref_en_i``, sets a ZQCS-owed flag at
expiry (a further expiry while owed sets nothing more). An owed ZQCS is issued like a normal
refresh (below, without the drain steps) and clears the flag. One sequencer issues all of this
unit's commands, so a ZQCS never overlaps a refresh of its rank; the command scheduler holds
tRFC after a REF before the ZQCS and tZQCS after the ZQCS before any command.

Operation sequencer
-------------------

One operation at a time (rank ``r``, command REF or ZQCS). Choice in state ``IDLE`` while
``ref_hold_i`` is low (none while it is high), first match:

1. a pending PHY update, or an owed controller-update window while no urgent refresh is owed:
   the updater runs (next sections) and the sequencer stays in ``IDLE`` until it ends;
2. an urgent refresh (lowest rank first);
3. an extra REF requested by ``xref_req_i`` (lowest rank first; below);
4. an owed ZQCS;
5. a normal refresh;
6. a pull-in refresh.

A REF of each kind is chosen only within its rank's REF window limit (section "REF window").
While the safety monitor's alert sequence runs (``seq_i``, from the cycle after its alert to its
resume) only choice 1 for a PHY update and choice 2 are made: the sequence shows this unit's
requests only in its refresh windows, which open while a rank is at its limit or the PHY
requests an update (``doc/units/safety.rst``, "Refresh window"), and any other operation would
be served there first and delay the urgent ones.

States of one operation:

=============  ==================================================================================
state          action, exit
=============  ==================================================================================
``RUN_WAIT``   normal refresh only: waits while ``drain_run_i`` is high, the pools are not
               empty and ``init_done_i`` is high (a write drain in progress ends first, bounded
               by the low watermark; a drain forced by the power manager's quiesce stays on with
               empty pools; before init done, as in training after a recovery start with
               requests queued, no queued write issues and the run cannot end); no block yet,
               since the run may need ACTs to rank ``r``
``FLUSH``      normal refresh only: ``act_block_o[r]`` and ``drain_req_o``: queued writes issue
               their row hits now instead of waiting for tRFC; ends when the rank is idle or
               *quiet* (no column command to it for ``QUIET_CYCLES`` = 8 cycles), and at the
               latest after ``FLUSH_MAX`` = 4 x (``rd_pool`` + ``wr_pool``) cycles (384 in
               ``vision_main``, 64 in ``dashcam_lite``): row hits that keep arriving for rows
               open in other banks can keep the rank from falling quiet, and the block would
               then hold back every row miss of the rank until the refresh turned urgent
``STOP``       ``maint_stop_o[r]`` (and ``act_block_o[r]``) from here to the grant; one cycle:
               to ``CMD`` if ``rank_idle_i[r]``, else to ``PREA``
``PREA``       request PREA (``cs`` = rank ``r``) until granted
``CMD``        request REF or ZQCS (``cs`` = rank ``r``) until granted; then ``IDLE``
=============  ==================================================================================

Urgent, pull-in, extra and ZQCS operations start in ``STOP``. A normal refresh that becomes urgent in
``RUN_WAIT`` or ``FLUSH`` goes to ``STOP`` at once: an urgent refresh pre-empts a write drain run
(writes to the other ranks continue; writes to rank ``r`` wait for the refresh). A PHY update
request, or an urgent refresh of another rank, arriving in ``RUN_WAIT`` or ``FLUSH`` returns the
sequencer to ``IDLE`` (nothing was requested yet; the refresh stays owed): a normal refresh
waiting for a drain run never holds back another rank's urgent one. Once a request is raised (``PREA``, ``CMD``) it is held with
a stable payload until granted, unless ``ref_en_i`` falls (software starts a new
initialization, RESET_n goes low): the request is then withdrawn and the sequencer and the updater
return to idle. An operation other than an urgent refresh (ZQCS, extra REF, pull-in, normal
refresh not urgent) that is in ``RUN_WAIT``, ``FLUSH`` or ``STOP`` while ``seq_i`` is high (no
request raised yet) is given up: the owed ZQCS, refresh or extra-REF request stays and is chosen
again after the sequence. A request already raised is held until its grant, so at most one
operation of another kind, chosen before the sequence, comes before its urgent refreshes; an
update window that began before the sequence runs to its end.

Bounds: ``RUN_WAIT`` lasts until the refresh becomes urgent at most, ``FLUSH`` ``FLUSH_MAX``
cycles at most. From ``STOP`` the
operation waits only for commands granted before the stop (tRAS, tRTP, write recovery before the
PREA, ``csr.tm.ras`` / ``wtp`` at most), tRP, tRFC or tZQCS of an earlier operation of the same rank,
and a higher-priority maintenance source (the REF window limit holds no owed refresh, section
"REF window"). The distance between two REFs to a rank is so at most ``P`` intervals plus that
bound, plus an update window that opened before (at most
``CTRLUPD_TIME.MAX`` or the PHY's update time).

Extra REF
~~~~~~~~~

An extra REF (activation counting, ``doc/units/rhm.rst``, mode 1) is requested per rank by
``xref_req_i[r]``, a level held until ``xref_done_o[r]``; the sequencer runs it as an operation
(``STOP``, ``PREA`` if the rank is not idle, ``CMD`` REF) and pulses ``xref_done_o[r]`` in the
cycle of the REF's grant. It does not change the owed count ``o`` and is not counted in
``REF_CNT``, ``REF_POSTPONE_CNT`` or ``REF_PULLIN_CNT`` (the activation-counting unit counts it in
``RHM_XREF_CNT``), so the periodic refresh the rank is owed is never reduced. It comes after an
urgent refresh and before ZQCS and normal refreshes; nothing is issued to a rank in self-refresh,
so an extra REF requested then waits for the exit. With ``xref_req_i`` low (the reset state of the
activation-counting unit) no extra REF is issued.

An extra REF takes no credit against the periodic schedule (``doc/units/rhm.rst``, "Extra REF",
gives the DDR4 rules on REFs in advance); it is held by the REF window limit (next section) like
a pull-in. A held extra REF still raises ``ref_due_o[r]``.

``refi_tick_o[r]`` is the interval expiry of rank *r* (``o`` + 1), one pulse per interval.

``ref_due_o[r]`` = a normal or urgent refresh owed or ZQCS owed or ``xref_req_i[r]`` (rank not in self-refresh), or an operation for rank
``r`` in progress, or the updater between its start and its end. A rank in power-down takes no
command: the power manager must bring it out (PDX) for the operation to be granted.

REF window
~~~~~~~~~~

DDR4 allows at most 16 REF commands to a rank within 2 x tREFI. Per rank the unit counts ``w``,
the REFs of every kind (normal, urgent, pulled-in, after self-refresh exit, extra) granted in the
rank's current interval (from the cycle of its expiry on) and in the two intervals before it
(three counts of up to 16, shifted at each expiry; a hold, self-refresh or a new initialization
clears nothing: the interval that holds it only counts longer), less the REFs handed back: a
hand-back takes 1 off the youngest of the three counts that holds one (its REF's own count or a
younger one, so ``w`` falls no earlier than with its own), as its device did not execute it. The
REF issued again in its place counts instead, so a handed-back REF never holds an owed or
urgent one at the first rule below. The REFs that count are those the devices executed, except
for a handed-back REF that its device did execute (safety monitor specification, "Refresh
hand-back"): with such REFs the device can see more than ``w``. With ``n`` = ``d`` if positive,
plus 1 while the refresh after a self-refresh exit is owed (the refreshes the rank must still
be given), the sequencer chooses, in ``IDLE``:

* any REF for rank ``r`` only while ``w`` < 16;
* a pull-in or an extra REF only while ``w + n`` <= 11.

Bound. Every interval is at least ``refi`` cycles (``csr.tm.refi``, tREFI rounded down to core
cycles) long, so 17 REFs less than 2 x tREFI apart on the pins (the REFs are issued on one DFI
phase, a fixed time after their grant) are granted within ``2 * refi + 1`` cycles, which lie
between an expiry and the third expiry after it, both cycles included. No other REF of the
rank is granted between a choice and its grant (one operation at a time), so the REFs before the
grant in such a span are at most the ``w`` of the choice: the first rule alone keeps every span,
and so every 2 x tREFI, at 16 REFs granted and not handed back. The second keeps room for the refreshes that must follow: in
a span that holds a pull-in or extra REF, at most ``n + 3`` owed refreshes are granted after it
(``n``, plus one per expiry up to the span's end), one more for a self-refresh exit, so 11 + 1 +
4 <= 16. The owed, urgent and post-exit refreshes therefore never meet the first rule (the
periodic schedule and its bounds, section "Operation sequencer", are unchanged), except after a
deadline fault (``d`` > ``P``) or with three or more self-refresh exits of the rank within three
intervals; there the first rule holds the REF until an expiry lowers ``w``. Pull-ins and extra
REFs held by the second rule are allowed again at the latest from the cycle after the third
expiry of the rank (with no self-refresh exit in between): ``w`` then counts only owed
refreshes granted since the hold began, and ``w + n`` <= ``P + 3`` <= 11. An extra REF therefore
waits at most about three intervals for the limit, and pull-ins stop before ``I`` when extra
REFs took the room.

DFI controller-update windows
-----------------------------

A counter of ``csr.maint.ctrlupd_interval`` cycles (0 = off) makes a window owed at expiry. When
the sequencer lets the updater run:

1. ``maint_stop_o`` for every rank; for each populated rank that is not idle and not in
   self-refresh the updater requests PREA through the sequencer's port (so that no bank machine
   has a precharge to issue during the window).
2. Wait until every populated rank is idle or in self-refresh and ``dfi_idle_i`` is high, without
   a break for ``UPD_SETTLE`` = 16 cycles (a command to a rank makes it not idle for a cycle).
3. ``dfi_ctrlupd_req`` rises and is held for at least ``CTRLUPD_TIME.MIN`` cycles, and beyond that
   while ``dfi_ctrlupd_ack`` is high; it falls when both are over, or at ``CTRLUPD_TIME.MAX``
   cycles at the latest.
4. When the request falls with ``dfi_ctrlupd_ack`` still high (at ``CTRLUPD_TIME.MAX``), the
   stop is kept until the acknowledge falls, without a timer. The fault is the safety monitor's
   ``CTRLUPD`` watchdog (safety monitor specification, "DFI handshake watchdogs"), the one
   detector of the handshake, which watches the same pins with the same ``CTRLUPD_TIME.MAX``;
   this unit detects nothing: its one counter on the handshake is the request's length (held
   ``MIN`` to ``MAX`` cycles, a requirement the DFI specification puts on the controller), and it
   compares no acknowledge against a bound.
5. The stop falls; the interval counter restarts at the end of the window.

PHY update requests
-------------------

When ``dfi_phyupd_req`` is high (type in ``dfi_phyupd_type``) and the sequencer lets the updater
run: the same steps 1 and 2 as above, then ``dfi_phyupd_ack`` rises and is held while
``dfi_phyupd_req`` is high; when the request falls the acknowledge falls in the next cycle and the
stop is released. An acknowledge later than ``PHYUPD_RESP`` still follows as soon as the channel is
idle, and a request held longer than ``PHYUPD_MAX[type]`` is still acknowledged until it falls;
both are faults of the safety monitor's ``PHYUPD`` and ``PHYUPD_HOLD`` watchdogs (safety monitor
specification, "DFI handshake watchdogs"), the one detectors of the PHY update handshake, not of
this unit, which has no counter running during a PHY update.

Refresh intervals keep counting during an update; owed refreshes are issued after it. The
response bound includes an operation of the sequencer already past ``FLUSH`` (its PREA, tRP and the
REF's grant) and the PREAs of step 1; ``PHYUPD_RESP`` must cover them.

Hazards
-------

* The update windows stop only this unit's and the bank machines' commands (ACT and column
  commands by the stop, precharges by closing every bank first). ``ref_due_o`` is high for every
  rank from the updater's start: the power manager enters no power state while it is high and
  brings a rank in power-down out (PDX). The settle time of step 2 covers a power-down entry the
  power manager had already requested, tCKE and that exit, so that no command falls into the
  window. A rank in self-refresh stays there (no command).
* A refresh and a read-modify-write: the RMW lock is on the address, not the bank, so a refresh may
  come between the RMW's read and write; the write then reopens the row.
* ``act_block_o`` is not raised in ``RUN_WAIT``: a drain run that needs ACTs to rank ``r`` would
  otherwise not end before the refresh turned urgent. In ``FLUSH`` the block holds back the ACTs of
  rank ``r`` only; with the block joined to the stop (no ACT-block input in the command
  scheduler) ``FLUSH`` ends after ``QUIET_CYCLES``.

Assertions
----------

Maintenance request held with a stable payload until granted; ``cs`` one-hot, populated and not in
self-refresh; REF and ZQCS only from ``CMD``; ``o`` within -8..+15; ``maint_stop_o[r]`` high while
a request for rank ``r`` is raised; ``dfi_ctrlupd_req`` held while ``dfi_ctrlupd_ack`` is high
(until the maximum); ``dfi_phyupd_ack`` only while ``dfi_phyupd_req`` was high in the cycle before;
every rank stopped while ``dfi_ctrlupd_req`` or ``dfi_phyupd_ack`` is high; the deadline fault
output one cycle; the REF window count equal to the sum of its three interval counts and at most
16; every REF chosen within the window limits; during an alert sequence no request raised but
an urgent refresh's or an update's (``a_seq_urgent_only``); and, apart from the counts (a record of the last
16 REF grants of each rank, restarted when ``csr.tm.refi`` changes, a hand-back taking its
youngest off), every REF at least ``2 * refi + 2`` cycles after the 16th REF of its rank before it
(``a_ref_window``).

What was run
------------

The unit runs in every top-level test of ``dv/tests/ci_tests.txt`` with the device model's
refresh-interval rule on (dashcam_lite: the whole list; vision_main: the performance tests and
the power-state tests). Controller-update windows and ZQCS were run by ``all_ports_random``,
``cam_mix``, ``power_down`` and ``quiesce`` on dashcam_lite with ``+DV_ZQCS_INTERVAL`` and
``+DV_CTRLUPD_INTERVAL`` set (no device-model or DFI-window violation); postponement 0 and 1 and
pull-in 0 by ``cam_mix`` and ``all_ports_random`` with ``+DV_REF_POSTPONE`` and
``+DV_REF_PULLIN``. The refresh tests of the test plan (``refresh``, ``dfi_update``,
``refresh_rmw``) ran on dashcam_lite and passed; they are the runs that exercise PHY update
requests. With training at bring-up and the refresh obligation counted from the ZQCL of init,
``refresh`` and ``refresh_rmw`` (postponement 1: a REF in every interval of training) passed on
dashcam_lite (seeds 1 to 3) and vision_main (seed 1), with the tests' own debt model started at
the last ZQCL of init; the refresh windows of training also ran in ``make utest UTEST=init_train``
against a refresh stand-in. With the update handshakes counted only for the controller-update
request's length (no count during a PHY update, no acknowledge compared against a bound),
``dfi_update`` passed on dashcam_lite (seed 1).
