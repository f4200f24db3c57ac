Bank machines (``rtl/bank``)
============================

The bank machines hold, per DRAM bank, the open/closed state and the bank's own timers (tRCD,
tRP, tRAS, tRC, tRTP, write recovery, auto-precharge to ACT), turn the transaction scheduler's
candidate of the bank (an entry index and a few bits, ``elb_cand_t``) into the next DRAM command
(ACT, PRE or a column command) and request it from the command scheduler in index form
(``elb_bank_req_t``) when the bank's timers allow it. The request is a register: it is the
command scheduler's stage 1. They apply the page policy (open, closed, adaptive), close idle
banks on request (``close_req_i``) and follow the maintenance commands that change bank state
(PREA, PRE, ACT from a maintenance port). They hold no row address: row hits come from the
candidate's event-maintained ``row_hit`` bit, and the row of an ACT is read from the pool
by the command scheduler at the grant.

.. contents::
   :local:

Structure
---------

=====================  ==========================================================================
module                 function
=====================  ==========================================================================
``elb_bank_ctrl``      the unit: one ``elb_bank_fsm`` per bank (generate), one ``elb_bank_lru``
                       per rank, grant and maintenance decode, the per-rank idle summary, the
                       row-hit event
``elb_bank_fsm``       one bank: open state, timers, command selection, the request register
                       and the order key of the request
``elb_bank_lru``       one rank: least-recently-used order of its banks and the early-precharge
                       select of the adaptive policy
=====================  ==========================================================================

Banks are numbered flat, ``b = (rank * num_bg + bg) * banks_per_bg + ba`` (32 in ``vision_main``,
8 in ``dashcam_lite``); ``NB`` banks, ``NR`` ranks, ``BPR = num_bg * banks_per_bg`` banks per rank.

Interfaces
----------

Parameters: ``CFG``; ``cand_t`` (``elb_cand_t``), ``bank_req_t`` (``elb_bank_req_t``), ``gnt_t``
(``elb_gnt_t``), ``row_issue_t`` (``elb_row_issue_t``), all from ``ELB_TYPEDEFS(CFG)``;
``HIT_LAG`` (int, core cycles, default 4: the transaction scheduler's row-hit lag, below).
Elaboration checks: ``elb_cfg_ok(CFG)``; the struct widths match the configuration; the ``ts``
fields of ``cand_t`` and ``bank_req_t`` have one width ``AGE_W`` (taken from the field itself,
``$bits``), at least 2; ``1 <= HIT_LAG <= 16``.

=======================  =====  =========================  =======================================
port                     dir    type                       meaning
=======================  =====  =========================  =======================================
``clk``, ``rst_n``       in     logic                      core clock and reset
``csr_i``                in     ``elb_pkg::elb_csr_t``     ``csr_i.tm`` (rcd, rp, ras, rc, rtp,
                                                           wtp, rda_act, wra_act) and
                                                           ``csr_i.sched.page_policy``
``cand_valid_i``         in     ``[NB]``                   bank *b* has a candidate (register)
``cand_i``               in     ``cand_t [NB]``            the candidate (register)
``cand_next_valid_i``    in     ``[NB]``                   the next candidate is valid (register)
``cand_next_i``          in     ``cand_t [NB]``            the next candidate: the entry the bank
                                                           shows after a column grant of the
                                                           shown one (register; below)
``bank_hit_i``           in     ``[NB]``                   a queued request of bank *b* hits its
                                                           open row (registered)
``close_req_i``          in     logic                      close idle banks (level)
``bank_req_valid_o``     out    ``[NB]``                   request register: bank *b* requests
                                                           ``bank_req_o[b]``
``bank_req_o``           out    ``bank_req_t [NB]``        request register: ``cmd``, ``write``,
                                                           ``hp``, ``ts``, ``entry``
``key_real_o``           out    ``[NB]``                   order key of the request computed in
                                                           this cycle: it serves a candidate
``key_hp_o``             out    ``[NB]``                   order key: ``hp`` of that candidate
``key_top_o``            out    ``[NB]``                   order key: ``top`` of that candidate
``key_ts_o``             out    ``[NB][AGE_W]``            order key: ``ts`` of that candidate
``row_gnt_i``            in     ``gnt_t``                  granted row command (registered in the
                                                           command scheduler)
``col_gnt_i``            in     ``gnt_t``                  granted column command (registered)
``row_issue_i``          in     ``row_issue_t``            issued row-slot command: maintenance
                                                           commands are taken from here
``rank_idle_o``          out    ``[NR]``                   rank *r* idle (below)
``rank_closed_o``        out    ``[NR]``                   rank *r* closed (below)
``row_hit_o``            out    logic                      row-hit event for ``ROW_HIT_CNT``
``vic_req_i``            in     ``[NB]``                   victim refresh requested for bank *b*
                                                           (register of ``elb_rhm``; below)
``vic_done_o``           out    ``[NB]``                   bank *b*'s victim row is closed again
                                                           (pulse; below)
``key_vic_o``            out    ``[NB]``                   order key: the request is a victim-
                                                           refresh request (ahead of all others)
=======================  =====  =========================  =======================================

Cycle conventions
~~~~~~~~~~~~~~~~~

The command scheduler has two stages (``doc/units/cmd.rst``); its stage 1 is this unit's request
register. With its timing:

* In cycle ``q`` the bank computes its request, combinationally from registered values only, and
  loads it into its request register at the end of ``q``; ``bank_req_valid_o`` /
  ``bank_req_o`` show it in ``q + 1``, where stage 2 may grant it. The **grant cycle** ``g(X)`` of
  a command X is the cycle of its stage-2 pick. A request computed in ``q`` therefore means: the
  bank's own timers allow X if it is granted in ``q + 1``. "The request of cycle ``q``" below is
  the one computed in ``q`` (shown by the register in ``q + 1``).
* ``key_real_o``, ``key_hp_o``, ``key_top_o``, ``key_ts_o`` in ``q`` are the order keys of the request computed in
  ``q``; the command scheduler registers their pairwise order at the end of ``q``, beside the
  request register, and applies the command type in stage 2. The keys are selects of candidate
  register fields by registered conditions (own column grant seen, candidate valid), never a
  function of the bank's timers or state, so no path runs from the candidate through the request
  logic into the age compare.
* The bank sees its own grant one cycle after the pick, in ``g + 1``, on ``row_gnt_i`` /
  ``col_gnt_i`` (``valid``, ``cmd``, ``bank`` = *b*), and updates its state and timers at the end of
  ``g + 1``. The command is on ``row_issue_i`` / the command scheduler's ``col_issue_o`` in
  ``g + 2``, and on the DFI pins in ``g + 2``, the same for every command; differences of grant
  cycles therefore equal differences of DRAM issue cycles.
* The request register shown in ``g + 1`` was computed in ``g``, before the bank knew of the grant
  of ``g``: it is stale, and the command scheduler grants no bank in the cycle after it granted it.
* A maintenance command (``row_issue_i.valid & row_issue_i.maint``) is seen only on
  ``row_issue_i``, in ``g + 2``; its grant cycle is taken as ``issue cycle - 2``. The command
  scheduler grants no command of the bank machines to the ranks of a maintenance command in
  ``g + 1`` and ``g + 2``.
* Every ``csr.tm`` value ``v`` used here is a command-to-command distance in core cycles: the
  second command may be granted in ``g(first) + v`` or later. The register block produces
  ``v >= 1`` (8-bit fields). Timers are 9-bit down counters, so the auto-precharge bound below
  (up to 509 cycles) is held exactly, without saturation.
* ``csr.tm`` and ``csr.sched.page_policy`` are read every cycle; they change only while the channel
  is quiesced (applied timing registers), so a running bound never mixes two settings. The timer
  load values derived from ``csr.tm`` (the ``v - 3`` and ``v - 4`` forms and the row-hit lag
  maxima) are registered once in ``elb_bank_ctrl`` and shared by all banks, so they follow
  ``csr.tm`` one cycle later; no grant is seen within one cycle of a timing apply (the channel is
  quiesced then and a new request needs at least three cycles to a grant).

Candidate rule (interface with the transaction scheduler)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cand_valid_i`` / ``cand_i`` and ``cand_next_valid_i`` / ``cand_next_i`` are flop outputs of the
transaction scheduler with no combinational dependency on the grants. In the cycle ``g + 1`` in
which ``col_gnt_i`` shows a column grant (RD, RDA, WR, WRA) of bank *b*, the transaction scheduler
retires the granted entry and moves its next candidate up at the end of that cycle; its shown
candidate may still name the granted entry in ``g + 1``. So, in ``g + 1``:

* the bank ignores ``cand_i[b]`` and ``cand_valid_i[b]``;
* after an RD or WR (the bank stays open) it takes ``cand_next_i[b]`` instead, when
  ``cand_next_valid_i[b]`` is 1 and ``cand_next_i[b]`` does not name the granted entry (``entry``
  and ``write`` equal to ``col_gnt_i``); it may then request only a column command (rule 1 below);
* after an RDA or WRA it requests nothing (the bank closes at the end of ``g + 1``).

An entry is therefore never requested twice: the request of ``g`` (stale, not granted in
``g + 1``) names it, the request of ``g + 1`` does not, and from ``g + 2`` the candidate no longer
shows it. ``cand_next_i[b]`` is read in no other cycle. The top connects the next-candidate ports
to the transaction scheduler's next-candidate register; a transaction scheduler whose shown
candidate already moves to the next entry in the grant cycle is connected with ``cand_i`` on both
ports, which meets the same rule.

The transaction scheduler keeps every entry that ``cand_i`` or (in a grant cycle)
``cand_next_i`` shows in cycle ``q`` in its pool, eligible for a column command, until a column
grant seen in ``q + 2`` may name it: a request computed in ``q`` is granted in ``q + 1`` at the
earliest and seen by the pools in ``q + 2``.

Exact cycles, one bank with queued row hits E1, E2, E3 (``ccd_l`` = 2, ``vision_main``):

=========  ====================================  ==================================  ============
cycle      shown to the bank                     request computed (register next)    stage 2
=========  ====================================  ==================================  ============
``g - 1``  ``cand`` E1                           RD E1
``g``      ``cand`` E1                           RD E1 (stale in ``g + 1``)          grants E1
``g + 1``  ``col_gnt`` E1; ``cand`` E1 ignored;  RD E2                               none (stale)
           ``cand_next`` E2
``g + 2``  ``cand`` E2                           RD E2 (stale in ``g + 3``)          grants E2
``g + 3``  ``col_gnt`` E2; ``cand_next`` E3      RD E3                               none (stale)
``g + 4``  ``cand`` E3                           RD E3                               grants E3
=========  ====================================  ==================================  ============

A column command every 2 cycles, the tCCD_L of ``vision_main``; with ``ccd_l`` = 3
(``dashcam_lite``) the request of ``g + 1`` waits one cycle in stage 2 on the column counter and
the request of ``g + 2``, the same entry, is granted in ``g + 3``. Without a valid next candidate
in ``g + 1`` the next column command of the bank is granted in ``g + 3`` at the earliest, from the
candidate shown in ``g + 2``. Two banks in different bank groups alternate at one column command
per cycle (``ccd_s`` = 1): each is granted every second cycle by the table above.

Row-hit lag (rule for the transaction scheduler)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate's ``row_hit`` and ``more_hits`` and ``bank_hit_i`` are maintained by the transaction
scheduler from the issued row commands and therefore lag a change of the bank's row. ``HIT_LAG``
is that lag: for a row command of bank *b* granted in ``g`` (ACT, PRE, RDA or WRA, or a maintenance
PREA, PRE or ACT), ``row_hit`` and ``more_hits`` of ``cand_i[b]`` and ``cand_next_i[b]`` and
``bank_hit_i[b]`` reflect the new row state from cycle ``g + HIT_LAG`` on. The top sets
``HIT_LAG`` from the transaction scheduler's specification. The bank machine does not trust these
bits earlier:

* After an ACT (own or maintenance) granted in ``g``, a column command is granted no earlier than
  ``g + max(rcd, HIT_LAG + 1)``, and a PRE no earlier than ``g + max(ras, HIT_LAG + 1)``. Between
  the ACT and the hit bits the candidate that caused the ACT still shows ``row_hit = 0``; the PRE
  bound keeps that stale miss from closing the row, and the column bound keeps a ``row_hit = 1``
  left from the bank's previous row from addressing the new one.
* After a PRE, RDA or WRA the bank is closed and requests ACT whatever ``row_hit`` shows; its next
  ACT is at least ``rp >= 1`` and its first column at least ``HIT_LAG + 1`` cycles after that ACT.
* With DDR4 timings (tRCD >= 12.5 ns, tRAS >= 32 ns, i.e. ``rcd >= 5`` and ``ras >= 13`` core cycles
  at 400 MHz) and ``HIT_LAG <= 4`` neither bound is ever raised by ``HIT_LAG``; the assertion
  ``a_ras_covers_hit_lag`` flags a programming where ``ras <= HIT_LAG``.

An entry named by a request stays in its pool until its column command: the transaction
scheduler never retires (forwards) an entry while it is shown as a candidate or next candidate,
nor in the two cycles after (see "Candidate rule"), so the pool reads at the grants
(``doc/units/cmd.rst``) always read the requested entry.

Bank state machine
------------------

Two states per bank: ``CLOSED`` and ``OPEN``. Reset: ``CLOSED``, every timer expired.

Timers. Each bound "command B no earlier than grant cycle ``x``" is kept as a down counter that
allows the request computed in ``q`` when ``q >= x - 1``. Bounds
combine by maximum: a timer never becomes earlier because of a later command.

=================================  ==========================  ===================================
event (seen in cycle)              next state                  bounds (grant cycle g)
=================================  ==========================  ===================================
own ACT (``row_gnt_i``, g + 1)     ``OPEN``                    column >= g + max(rcd, HIT_LAG+1);
                                                               PRE >= g + max(ras, HIT_LAG+1);
                                                               ACT >= g + rc
own PRE (g + 1)                    ``CLOSED``                  ACT >= g + rp
own RD (``col_gnt_i``, g + 1)      unchanged                   PRE >= g + rtp
own WR (g + 1)                     unchanged                   PRE >= g + wtp
own RDA (g + 1)                    ``CLOSED``                  ACT >= max(g + rda_act, P + rp)
own WRA (g + 1)                    ``CLOSED``                  ACT >= max(g + wra_act, P + rp)
maintenance PREA, ``cs[rank]``     ``CLOSED``                  ACT >= g + rp
(``row_issue_i``, g + 2)
maintenance PRE, this bank         ``CLOSED``                  ACT >= g + rp
maintenance ACT, this bank         ``OPEN``                    as own ACT
maintenance REF, SRE, MRS, ZQCL,   unchanged                   none
ZQCS, SRX, PDE, PDX
=================================  ==========================  ===================================

``P`` is the earliest cycle at which a PRE of the bank could have been granted instead of the
RDA/WRA: the DDR4 device delays the internal precharge of RDA/WRA until tRAS is met (tRAS lockout)
and the earlier read-to-precharge and write recovery. The bank takes ``P`` from its PRE timer in
``g + 1`` (value ``c``): ``P = g + 2 + c``. This is never earlier than the true bound ``max(g,
g(ACT) + ras, g(RD') + rtp, g(WR') + wtp)`` and at most two cycles later. ``rda_act`` /
``wra_act`` (AL + tRTP + tRP and WL + BL/2 + tWR + tRP) cover the command's own precharge. An
RDA/WRA may be granted before tRAS has elapsed; an independent checker must apply the tRAS lockout
to the internal precharge and check ``ACT >= internal precharge + tRP`` and ``ACT >= ACT + tRC``,
not ``RDA >= ACT + tRAS``.

Because a bank learns of its own grant in ``g + 1``, the earliest request after a command granted
in ``g`` is made in ``g + 2`` (granted ``g + 3``), except a column after RD or WR (next paragraph):
a bound below ``g + 3`` is held as ``g + 3``. A maintenance command granted in ``g`` is seen in
``g + 2``; the bank's first request after it is made in ``g + 3`` (granted ``g + 4``), and
``rank_idle_o`` counts the ACT as allowed from ``g + 4``: a bound below ``g + 4``
is held as ``g + 4`` there. With the DDR4 bins of the shipped configurations every bound is at
least 3 after an own command (tRTP at DDR4-3200: 3 core cycles) and at least 4 after a maintenance
command (tRP, tRCD, tRC, tRAS), so neither floor ever binds.

Command allowed (by the bank's own timers) for a grant in cycle ``t``:

* **ACT allowed**: ``t`` is at or after every ACT bound above.
* **Column allowed**: ``t`` is at or after the column bound of the last ACT.
* **PRE allowed**: ``t`` is at or after every PRE bound since the last ACT.

Request rule
~~~~~~~~~~~~

Each cycle ``q`` the bank computes one request, combinationally from registered values only
(``cand_valid_i``, ``cand_i``, ``cand_next_valid_i``, ``cand_next_i``, ``bank_hit_i``,
``close_req_i``, ``row_gnt_i``, ``col_gnt_i``, ``row_issue_i``, its own state and timers, the LRU
state and ``csr``), and loads it into its request register at the end of ``q``. The *selected
candidate* ``c`` (valid ``cv``) is ``cand_next_i[b]`` (valid when ``cand_next_valid_i[b]`` and it
does not name the granted entry) in a cycle in which ``col_gnt_i`` shows an RD or WR of this bank,
else ``cand_i[b]`` (``cand_valid_i[b]``); see "Candidate rule". In priority order:

1. **Grant or maintenance in flight.** No request when ``row_issue_i`` shows a maintenance PREA
   whose ``cs`` includes the bank's rank, or a maintenance PRE or ACT with the bank's rank in ``cs``
   and its ``bg`` and ``ba``; or ``row_gnt_i`` shows a grant to this bank; or ``col_gnt_i`` shows an
   RDA or WRA to this bank (the state changes at the end of this cycle). When ``col_gnt_i`` shows
   an RD or WR to this bank, only a column request (rule 2, bank ``OPEN``, ``c.row_hit = 1``) may
   be made: a column needs no per-bank distance from a column, and the PRE timer is loaded only at
   the end of this cycle.
2. **Candidate** (``cv``):

   =========================  ==================================  ===========================
   bank state                 command                             requested when
   =========================  ==================================  ===========================
   ``CLOSED``                 ACT                                 ACT allowed
   ``OPEN``, ``c.row_hit``    RD / WR by ``c.write``; RDA / WRA   column allowed
                              under the closed policy with
                              ``c.more_hits = 0``
   ``OPEN``, ``!c.row_hit``   PRE                                 PRE allowed
   =========================  ==================================  ===========================

   ``bank_req_o[b]``: ``cmd``; ``write``, ``hp``, ``ts``, ``entry`` of ``c`` unchanged.
3. **Policy precharge** (no candidate, bank ``OPEN``, ``bank_hit_i[b] = 0``, PRE allowed), when
   the page policy or ``close_req_i`` asks for it (next section): PRE with ``write = 0``,
   ``hp = 0``, ``entry = 0``, ``ts = 0``.
4. Otherwise no request.

The request register (``bank_req_valid_o[b]`` reset to 0; ``bank_req_o[b]`` a datapath register
loaded when a request is made) shows in ``q + 1`` the request of steps 2 or 3 made in ``q``;
``bank_req_o[b]`` is meaningful only while ``bank_req_valid_o[b]`` is 1. The bank never requests
ACT while ``OPEN``, a column command or PRE while ``CLOSED``.

Order keys of the request computed in ``q``: ``key_real_o[b] = cv``, ``key_hp_o[b] = c.hp``,
``key_top_o[b] = c.top``, ``key_ts_o[b] = c.ts``. They describe the request only when one is made; with ``cv = 0`` the
request, if any, is a policy precharge, which the command scheduler ranks below every request
with ``key_real = 1`` (next sections).

Victim refresh
--------------

``vic_req_i[b]`` (a register of the activation-counting unit, ``doc/units/rhm.rst``) asks bank
*b* for one victim ACT/PRE pair to the row ``vic_row`` that the unit shows beside it.

**A row opened for a request gets its column command first.** The bank keeps a *column owed*
flag: set when its own ACT with ``vic`` = 0 is seen (the row was opened for its candidate), cleared
when its own column grant is seen or the row closes (own PRE, auto-precharge, maintenance PREA or
PRE) and when a maintenance ACT opens the bank. While ``vic_req_i[b]`` is high, column owed is set,
the selected candidate ``c`` is valid (``cv``) and a row hit, and no own column grant is seen in the
cycle, the bank is not yet in victim mode: it makes the column request of rule 2 with its ordinary
order keys. Victim mode begins in the cycle that column grant is seen (the bank then requests
nothing, rule 1) or as soon as the selected candidate is no valid row hit. So a victim refresh
never closes a row between the ACT of a queued request and that request's column command: such a
close would make the request activate its row again, each re-ACT counts against the row's
threshold and may trigger the next victim refresh, and the request could be closed out again and
again (a livelock of the request). The wait is bounded: the candidate is a row hit whose column
command is allowed once tRCD and the row-hit lag have passed, before tRAS allows the PRE that
victim mode would make; if the candidate changes to a miss or disappears (a dropped write-back), the
bank enters victim mode at once. An ACT granted in the cycle ``vic_req_i[b]`` rises (requested
before) is covered the same way.

While ``vic_req_i[b]`` is high and the bank is not held by a column owed, it is in *victim mode*:
it takes no candidate (no ACT, column command or policy
precharge for a queued request; ``cand_i`` and ``cand_next_i`` are ignored) and makes, instead of
rules 2 and 3 of the request rule (rule 1 still applies):

=================================  ==========================  ================================
bank state                         request                     when
=================================  ==========================  ================================
``OPEN``, row not a victim row     PRE                         PRE allowed (so after the column
                                                               commands already granted: tRTP,
                                                               write recovery, and tRAS)
``CLOSED``                         ACT (victim)                ACT allowed (tRP, tRC, the
                                                               auto-precharge bounds)
``OPEN``, the victim row           PRE                         PRE allowed (tRAS from the
                                                               victim ACT)
=================================  ==========================  ================================

Every such request has ``vic`` = 1 in ``bank_req_o[b]`` (``write`` = 0, ``hp`` = 0, ``ts`` = 0,
``entry`` = 0) and order keys ``key_real_o`` = 1, ``key_vic_o`` = 1, ``key_hp_o`` = 0,
``key_top_o`` = 0, ``key_ts_o`` = 0; the command scheduler ranks victim requests ahead of every other bank request
and takes the ACT's row from ``vic_row`` (``doc/units/cmd.rst``). The victim ACT's grant (seen in
``g + 1``) opens the bank with the state table's ACT bounds and marks the open row as a victim
row. ``vic_done_o[b]`` pulses for one cycle when the victim row is closed: in the cycle its own
PRE grant is seen, or a maintenance PREA or PRE of the bank is seen (``row_issue_i``) while the
open row is a victim row. The unit then shows the next victim row or drops ``vic_req_i[b]`` at
the end of that cycle, so the bank sees the new value in the next cycle (in the done cycle itself
it makes no request, rule 1). A victim row is never served by a column command. If
``vic_req_i[b]`` falls while a victim row is open (the unit was cleared by an init start), the
row is treated as an ordinary open row. The ACT and PRE of victim mode are ordinary bank-machine
row commands for every timing rule (state table, ``rank_idle_o``, ``rank_closed_o``), and the
victim ACT does not count as a row miss. Between a victim ACT and the following PRE the
transaction scheduler's row-hit bits follow the victim row; victim mode does not read them, and
after the PRE the bank is closed and requests an ACT for its candidate as usual.

Timing: ``vic_req_i`` is a register, so the victim-mode select is a 2:1 choice in front of the
request register with no new path from the candidates.

Page policy and idle-bank close
-------------------------------

``csr.sched.page_policy`` (``elb_page_e``; the unused code 3 acts as open). An open bank is
*eligible for a policy precharge* when it has no candidate (``cand_valid_i[b] = 0``),
``bank_hit_i[b] = 0`` and no grant of the bank is seen on ``row_gnt_i`` / ``col_gnt_i`` in the
cycle.

* **Open.** No auto-precharge; a bank is precharged only for a candidate that misses.
* **Closed.** A column command is RDA/WRA when the candidate's ``more_hits = 0`` (no other queued
  request of the bank hits the row), else RD/WR. Every eligible bank requests a policy precharge
  (this happens when the request that kept the row open went elsewhere, e.g. it was forwarded, or
  after a maintenance ACT).
* **Adaptive.** No auto-precharge. Per rank, the least-recently-used eligible bank requests a
  policy precharge (at most one bank per rank per cycle). The order is kept per rank by
  ``elb_bank_lru``: a bank becomes the most recently used when its own ACT or column grant is seen
  (``row_gnt_i`` / ``col_gnt_i``, in ``g + 1``); when an ACT and a column command of two banks of
  the rank are seen in the same cycle, the column's bank is the more recent. After reset the
  order is by bank index (bank 0 of the rank least recent). Maintenance commands do not change
  the order.
  The early precharge hides tRP from the next miss to that bank; a bank that a queued request
  still hits is never chosen.
* **Idle-bank close.** While ``close_req_i`` is high, every eligible bank requests a policy
  precharge, under every page policy. The top drives ``close_req_i`` while a timing apply is
  pending (``apply_pending_o`` of the register block) or the power-state manager asks for a
  quiesce; with the ports stopped the channel then reaches the quiesced state (every bank closed)
  by itself, and the apply or the quiesce can complete.

Policy-precharge order (rule for the command scheduler)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A policy precharge must only take a row slot that no real request wants. It is made only when the
bank has no selected candidate, so its order key has ``key_real_o = 0``; the command scheduler
ranks every request with ``key_real = 1`` ahead of it, and policy precharges among themselves by
bank index. The rule needs no time base shared with the transaction scheduler.

Outputs
-------

* ``rank_idle_o[r]`` in cycle ``t``: every bank of rank *r* is ``CLOSED`` and its ACT is allowed for
  a grant in ``t`` (tRP after PRE/PREA, the auto-precharge bounds and tRC have elapsed; the ACT
  timer had expired in ``t - 1`` and no own grant and no maintenance command of the bank was seen
  in ``t - 1``), no request register of the rank is valid in ``t`` (no bank of the rank made a
  request in ``t - 1``), no grant to a bank of the rank is seen on ``row_gnt_i`` / ``col_gnt_i`` in
  ``t``, and no maintenance PREA, PRE or ACT of the rank shows on ``row_issue_i`` in ``t``. The
  register block uses it for the quiesced state of a timing apply.
* ``rank_closed_o[r]``: the same without the request term. The refresh unit and the power-state
  manager use it: they stop the rank before they wait for it, and a stopped rank's banks go on
  requesting while requests are queued, so ``rank_idle_o`` would never rise under traffic (a
  controller-update window waited forever).
* ``row_hit_o`` in cycle ``g + 2`` (the cycle the column command is on ``col_issue_o``) for a column
  grant ``g`` to a bank that has had a column grant since its last ACT (own or maintenance). The
  first column command after an ACT is the access the ACT opened the row for and is counted as a row
  miss through the ACT.

Stages, latency, throughput
---------------------------

* One pipeline register in the request path: the request register, which is the command
  scheduler's stage 1. The state is updated at the end of the cycle in which the grant is seen.
* Isolated read to an idle bank (empty-bank fast path of the transaction scheduler): candidate
  shown in ``c`` -> ACT request computed in ``c`` and registered -> granted by stage 2 in
  ``c + 1`` -> seen in ``c + 2`` -> ACT on the DFI pins in ``c + 3``; the column request is computed
  from ``c + 1 + max(rcd, HIT_LAG + 1) - 1`` (RDA under the closed policy) once ``row_hit`` is set,
  granted ``max(rcd, HIT_LAG + 1)`` after the ACT. The ACT request is registered in the cycle the
  candidate appears; nothing skips the register.
* Rate: one request per bank per cycle; a row command in any cycle its timers allow; column
  commands of one bank every second cycle while the next candidate is valid in each grant cycle
  (table in "Candidate rule": same-bank columns are ``ccd_l >= 2`` cycles apart anyway), every
  third cycle without it; all banks in parallel.

Timing
~~~~~~

Request path: ``cand_i`` / ``cand_next_i`` (registers) -> 2:1 select by the own column grant
(``col_gnt_i.bank`` compare, a register) -> state and timer flags -> command select -> request
register (about 8 gate levels). Order-key path: the same 2:1 select and the ``entry`` compare
against ``col_gnt_i`` -> ``key_*_o`` (about 4 gate levels) -> the command scheduler's age compare.
The grant decode (``row_gnt_i.bank``, a register) is a ``bank_w``-bit compare per bank. Every loaded
timer value (including ``P + rp``) is formed from registers: the registered load values above and
the bank's own timers. The LRU select is a
``BPR``-input AND per bank over the registered order matrix and the eligibility inputs.

Notes for an independent checker
--------------------------------

* Safety: every bound of the state table holds on the commands seen on ``row_issue_i`` and the
  command scheduler's ``col_issue_o`` (issue cycle = grant cycle + 2 for all commands, so distances
  are the same), with the RDA/WRA rule of the tRAS lockout above.
* The request rule is exact, so a checker may test liveness cycle by cycle: with a selected
  candidate, the request register in ``q + 1`` holds a request exactly when the table's condition
  held in ``q``.
* No entry is requested twice: the request computed in a cycle in which ``col_gnt_i`` names the
  bank never names the granted entry.
* Page policy, observable on the issued commands: under the open policy (``close_req_i`` low) there
  is no RDA/WRA and no PRE of a bank without a candidate that misses; under the closed policy a
  column command carries auto-precharge exactly when the selected candidate's ``more_hits`` is 0;
  under the adaptive policy a policy precharge (``hp = 0``, ``ts = 0``, ``entry = 0``, no candidate)
  goes only to the least-recently-used eligible bank of its rank; with ``close_req_i`` high every
  eligible open bank requests a precharge once its PRE is allowed.

Hazards
-------

* **Grant against a changing candidate.** The candidate is level information that may change in
  any cycle; the grant names the request by bank, command and entry, and the bank applies the
  granted command (``row_gnt_i.cmd``, ``col_gnt_i.cmd``), not its present request.
* **Stale requests.** The request of ``g`` does not yet know a grant of ``g``; the register shows
  it in ``g + 1``, where the command scheduler grants no bank it granted in ``g``. The request of
  ``g + 1`` knows the grant: rule 1 suppresses it after a row or auto-precharge grant, and after
  an RD or WR it comes from the next candidate, never from the granted entry.
* **Candidate still showing the granted entry.** In the grant cycle ``g + 1`` the candidate may
  name the granted entry (the transaction scheduler moves it up at the end of that cycle): the
  bank ignores it (see "Candidate rule").
* **Row-hit lag.** See "Row-hit lag" above: the column and PRE bounds after an ACT cover it.
* **Maintenance commands** are seen two cycles after their grant: the command scheduler grants no
  bank command of their ranks in between; in the cycle they are seen the bank requests nothing and
  loads the bounds counted from the grant cycle. The command scheduler guarantees that a PREA is
  granted only when each open bank of its ranks may precharge; the bank checks it by assertion.
* **REF, SRE** need every bank of the rank closed with tRP done; checked by assertion.

Error cases
-----------

No fault is reported by this unit. Illegal combinations (grant to a bank whose request register
did not hold that command in the cycle of the pick, grant of the wrong slot, maintenance ACT to an
open bank, REF or SRE to a rank with an open bank) are caught by the assertions below in
simulation.

Assertions
----------

``elb_bank_ctrl``: a row grant names a bank whose request register held that row command (ACT,
PRE) in the pick cycle, a column grant one whose register held that column command and entry; one
policy-precharge select per rank at most under the adaptive policy; ``a_ras_covers_hit_lag``: an
own ACT is granted only while ``ras > HIT_LAG``.

``elb_bank_fsm``: in victim mode no column request and no request with ``vic`` = 0; while
``vic_req_i`` is high, a request with ``vic`` = 0 only as the column command of a row with column
owed, and no victim PRE of such a row while its candidate is a row hit;
``vic_done_o`` only in victim mode; no ACT request while open, no column or PRE request while closed; no request in
the cycle its own row or auto-precharge grant is seen; the request computed in the cycle of an own
column grant names another entry than the granted one; no grant to the bank while a maintenance
command to it is in issue; a maintenance PREA or PRE of an open bank only where a PRE was allowed;
REF / SRE only to a closed, idle bank; and an independent check of every timer: a second,
cycle-stamp based model in the assertion block checks each granted ACT, PRE and column command
against tRCD, tRP, tRAS, tRC, tRTP, write recovery and the auto-precharge bounds above.
