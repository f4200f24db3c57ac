Command scheduler (``rtl/cmd/``)
================================

The command scheduler is the second level of the scheduler. It picks in two stages: every core
cycle it grants up to one row-slot command (ACT or PRE of a bank machine, or one maintenance
command) and one column command (RD, RDA, WR, WRA of a bank machine) against the rank and
bank-group constraints of DDR4. The grants are registered in index form (bank, command, pool
entry); they update the bank machines and its own timing, and address the two pool reads of the
transaction scheduler, whose results it registers as the full issued commands that drive DFI.

.. contents::
   :local:

Modules
-------

==========================  ======================================================================
module                      function
==========================  ======================================================================
``elb_cmd_sched``           unit top: per-bank legality, bypass guard
``elb_cmd_gnt``             grant registers (index form and the row-slot command in issue form)
                            and issue registers with the pool-read payload
``elb_cmd_issue_chk``       the independent constraint checker on the issued commands
                            (simulation only)
``elb_cmd_maint_arb``       maintenance ports: legality per command class, fixed-priority grant,
                            the granted command in issue form
``elb_cmd_order``           stage 1: the registered pairwise order of the requests' keys
                            (candidate, priority, age); stage 2: the command type applied to
                            equal keys
``elb_cmd_pick``            stage 2: one row and one column winner among the legal requests over
                            the registered order, and the oldest eligible column request
``elb_cmd_rank_timing``     rank and bank-group constraints between bank-machine commands: column
                            counters (tCCD, tWTR, read-to-write, rank to rank), ACT counters
                            (tRRD), tFAW windows
``elb_cmd_maint_timing``    per-bank open and precharge tracking, per-rank maintenance timers,
                            power-down and self-refresh state, legality of each maintenance
                            command class
==========================  ======================================================================

Interfaces
----------

Ports exactly as instantiated in ``elb_ddrc``. ``NB`` banks, ``NR`` ranks, ``NM =
ELB_NUM_MAINT`` maintenance ports. Flat bank index ``b = (rank * num_bg + bg) * banks_per_bg +
ba``; the rank and bank group of bank ``b`` are constants of its index. Parameters: ``CFG``;
``bank_req_t`` (``elb_bank_req_t``), ``gnt_t`` (``elb_gnt_t``), ``sched_req_t``
(``elb_sched_req_t``), ``row_issue_t``, ``col_issue_t``, ``maint_req_t``, all from
``ELB_TYPEDEFS(CFG)``. ``AGE_W`` is the width of ``bank_req_t``'s ``ts`` field, taken from the field
(``$bits``). Elaboration checks: ``elb_cfg_ok(CFG)``; bank groups and banks per group are powers
of two; the row fits the DFI address; the struct widths match the configuration; ``AGE_W >= 2``.

===========================  ===  ===============================================================
port                         dir  meaning
===========================  ===  ===============================================================
``csr_i``                    in   applied register values; ``csr_i.tm`` distances in core cycles
``bank_req_valid_i[NB]``     in   bank ``b`` requests ``bank_req_i[b]``: the bank machine's
                                  request register, stage 1 (level; legal by the bank's own
                                  timers for a grant in this cycle)
``bank_req_i[NB]``           in   ``elb_bank_req_t`` (register): ``cmd`` (ACT, PRE, RD, RDA, WR,
                                  WRA), ``write``, ``entry``; ``hp`` and ``ts`` are not read
                                  (the order took them a cycle earlier from the keys)
``key_real_i[NB]``           in   order key of the request that bank ``b`` registers at the end
                                  of this cycle: it serves a candidate (0: policy precharge)
``key_hp_i[NB]``             in   order key: high priority
``key_top_i[NB]``            in   order key: a read of class HIGH or REG at insertion (top)
``key_ts_i[NB][AGE_W]``      in   order key: age (``ts``), compared wrap-safe
``key_vic_i[NB]``            in   order key: a victim-refresh request (``doc/units/bank.rst``,
                                  "Victim refresh")
``vic_row_i[NB]``            in   the victim row of bank ``b`` (register of ``elb_rhm``): the
                                  row of a victim ACT, read one cycle after its grant
``act_block_i[NR]``          in   no new bank-machine ACT to rank ``r`` (level)
``row_gnt_o``                out  ``elb_gnt_t``, registered: the bank-machine row command granted
                                  by stage 2 in the cycle before (``valid``, ``cmd`` ACT or PRE,
                                  ``write``, flat ``bank``, ``entry``)
``col_gnt_o``                out  ``elb_gnt_t``, registered: the column command granted in the
                                  cycle before
``row_rd_i``                 in   ``elb_sched_req_t``: pool read of ``row_gnt_o.entry`` (pool by
                                  ``row_gnt_o.write``), same cycle
``col_rd_i``                 in   ``elb_sched_req_t``: pool read of ``col_gnt_o.entry``, same cycle
``maint_valid_i[NM]``        in   maintenance request of source ``s`` (valid/ready)
``maint_i[NM]``              in   ``elb_maint_req_t``: ``cmd``, ``cs``, ``bg``, ``ba``, ``a``
``maint_ready_o[NM]``        out  grant of source ``s``, combinational, one-hot or zero
``maint_stop_i[NM][NR]``     in   source ``s`` stops ACT and column grants to rank ``r`` (level)
``row_issue_o``              out  ``elb_row_issue_t``, registered, valid two cycles after the
                                  stage-2 pick
``col_issue_o``              out  ``elb_col_issue_t``, registered, valid two cycles after the
                                  stage-2 pick
===========================  ===  ===============================================================

* Bank requests are level information, not a handshake: a bank machine's request register shows
  the command that its own timers (tRCD, tRP, tRAS, tRC, tRTP, write recovery) allow for a grant
  in the cycle it is shown, and may change or drop it in any cycle. The scheduler does not re-check
  the per-bank timers. A bank request whose ``cmd`` is not ACT, PRE, RD, RDA, WR or WRA is never
  granted (assertion ``a_bank_cmd_known``).
* The order keys are not registers: they are selects of the transaction scheduler's candidate
  registers in the bank machines (``doc/units/bank.rst``), a few gate levels from flops, and the
  order module registers their pairwise compare at the end of the cycle, beside the request
  registers that they describe.
* ``row_gnt_o`` / ``col_gnt_o`` are valid for one cycle. In that cycle the bank machines apply the
  command to the bank's state, the transaction scheduler reads the entry (combinationally, one
  N:1 select per port) and retires it on a column grant, and this unit loads its timing state.
  ``row_gnt_o`` carries bank-machine commands only; a maintenance grant shows on ``maint_ready_o``.
  For a policy precharge (no entry behind it) ``row_gnt_o.entry`` is 0 and ``row_rd_i`` is not
  used.
* Maintenance requests are valid/ready: ``maint_valid_i[s]`` and ``maint_i[s]`` are held stable
  until ``maint_ready_o[s]`` (assertions ``a_maint_hold``, ``a_maint_stable``). A source never
  withdraws a raised request, not even at a timeout of its own: there is no abort, as a grant
  in the cycle of a withdrawal could not be undone. A source that times out reports it and keeps
  the request until the grant (the init sequencer: ``doc/units/init.rst``, "Errors and
  timeouts"). ``cs`` is nonzero.
  Accepted maintenance commands: ACT, PRE, PREA, REF, MRS, ZQCL, ZQCS, SRE, SRX, PDE, PDX, and RD
  from the init port only (the MPR read of training, one rank in ``cs``). A request for any other
  command (NOP, RDA, WR, WRA, RD from another port) is never granted (assertion
  ``a_maint_cmd_known``).
* ``maint_ready_o`` does not depend combinationally on ``maint_ready_o`` of another unit; no input
  may depend combinationally on a grant output (``row_rd_i`` and ``col_rd_i`` depend on the
  registered grants only).

Issued commands
~~~~~~~~~~~~~~~

``row_issue_o`` two cycles after a row-slot pick (one cycle after ``row_gnt_o`` or
``maint_ready_o``):

* bank-machine ACT / PRE: ``cmd``; ``maint`` = 0; ``cs`` = one-hot of the bank's rank; ``bank`` =
  ``b``; ``bg``, ``ba`` of ``b``; ``a`` = ``row_rd_i.addr.row`` (zero-extended to A17..A0) for ACT,
  0 for PRE (A10 = 0). For a victim-refresh request (``bank_req_i[b].vic`` = 1, carried in
  ``row_gnt_o.vic``) ``vic`` = 1 and an ACT's ``a`` = ``vic_row_i[b]`` (a ``NB``:1 select by the
  registered grant, in the same cycle as the pool read); ``vic`` = 0 on every other command.
* maintenance command of source ``s``: ``cmd``; ``maint`` = 1; ``cs``, ``bg``, ``ba`` and ``a`` of
  the request, except that A10 is forced to 1 for PREA and ZQCL and to 0 for PRE and ZQCS;
  ``bank`` = the flat index of (lowest rank in ``cs``, ``bg``, ``ba``). A maintenance RD (MPR
  read) stays in this form on ``row_issue_o`` (``cmd`` = RD, ``maint`` = 1, ``a`` = column
  address); the DFI interface puts it on the column phase (``doc/units/dfi.rst``).

``col_issue_o`` one cycle after ``col_gnt_o``: ``cmd`` of the grant, ``req`` = ``col_rd_i`` and
``slip`` (nCK, 0 to ``R - 1``): the write's delay from the column phase given by the write-burst
spacing (section "Write bursts with CRC"); 0 for reads and with write CRC off. In all other cycles
``valid`` = 0 and the other fields are undefined.

Timing model
------------

A command is *granted* in cycle ``g``: the cycle of its stage-2 pick (``maint_ready_o`` high for a
maintenance command). It shows on ``row_gnt_o`` / ``col_gnt_o`` in ``g + 1`` and on
``row_issue_o`` / ``col_issue_o`` and the DFI pins in ``g + 2`` (``doc/units/dfi.rst``). Every
distance below is between grant cycles, which equals the distance between issue cycles and
between the DFI cycles of the two commands.

A constraint of value ``v`` (a ``csr.tm`` field, in core cycles, already converted by the register
block with the fixed phase offset of the two commands) from command A granted in ``g1`` to command
B means: B is granted in ``g2 >= g1 + max(v, 1)``. It holds between every pair of commands, not
only consecutive ones. "RD" includes RDA and "WR" includes WRA throughout.

Column constraints (bank-machine commands)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Same rank:

==========  ==========================  ==========================
A -> B      same bank group             other bank group
==========  ==========================  ==========================
RD -> RD    ``ccd_l``                   ``ccd_s``
WR -> WR    ``ccd_l``                   ``ccd_s``
WR -> RD    ``max(ccd_l, wtr_l)``       ``max(ccd_s, wtr_s)``
RD -> WR    ``max(ccd_l, rtw)``         ``max(ccd_s, rtw)``
==========  ==========================  ==========================

Other rank: RD -> RD ``rd_rd_rank``, WR -> WR ``wr_wr_rank``, RD -> WR ``rd_wr_rank``, WR -> RD
``wr_rd_rank``.

With write CRC on (``csr.dfi.wr_crc_en``) WR -> WR in the same bank group takes ``ccd_l + 1``,
and consecutive writes on the channel follow the write-burst spacing below; the other distances
that start at a write already include the longer burst (the register block's conversion).

Write bursts with CRC
~~~~~~~~~~~~~~~~~~~~~

With write CRC on, a write burst is 10 UI, 5 nCK on DQ, so a write may follow the previous write
(any rank, any bank group) only 5 nCK later, where tCCD_S alone would allow 4. Counted in whole
core cycles that would be 2 cycles in vision_main (8 nCK); instead each write is placed
phase-exact:

* A write granted in cycle ``g`` with slip ``s`` sits at position ``P = g * R + col_phase + s``
  nCK (grant-cycle time; on the DFI pins two cycles later with the same phases).
* The next write, granted in ``g' > g``, needs ``P' >= P + 5``. Its slip is the smallest that
  meets this, ``s' = max(0, P + 5 - (g' * R + col_phase))``, and it is legal in ``g'`` only when
  ``s' <= R - 1``. So in vision_main (``R`` = 4) a write stream over alternate bank groups takes
  slips 0, 1, 2, 3 in four consecutive cycles and skips the fifth: 4 of 5 column slots, 5 nCK per
  write, never rounded up to whole cycles; in dashcam_lite (``R`` = 2) two writes in five
  cycles.
* Reads and MPR reads always have slip 0 and are not affected; the write-to-read distances cover
  a slipped write (below).
* Row-slot rule: a write whose position ``col_phase + s`` reaches ``R + row_phase`` is placed on
  the row phase of the next cycle (``doc/units/dfi.rst``, "Phases"), so no row-slot command, bank
  machine's or maintenance, is granted in the cycle after that write's grant. In vision_main
  (row phase 0, column phase 2) this is the write with slip 2, once per four writes of a stream;
  in dashcam_lite (row phase 0, column phase 1) every write with slip 1.
* Distances that start at a write (``wtp``, ``wra_act``, ``wtr_s``, ``wtr_l``, ``wr_wr_rank``,
  ``wr_rd_rank``) are converted by the register block with ``R`` nCK more while
  ``DFI_CTRL.WR_CRC_EN`` is set: 1 nCK for the longer burst and up to ``R - 1`` nCK of slip, so
  one core cycle more (``doc/registers.rst``). tWTR, tWR and the turnarounds are then counted from
  the end of the 10-UI burst of a slipped write. ``ccd_l`` serves reads too and is not
  converted so; the scheduler adds the cycle to WR -> WR in the same bank group itself. tCCD_S
  (4 nCK in every DDR4 speed bin) is covered by the 5-nCK spacing: ``ccd_s`` must not exceed 5
  nCK (1 core cycle in vision_main, 2 in dashcam_lite, as programmed).

Implementation: a 3-bit register ``wr_next_q`` holds ``max(0, P + 5 - (t * R + col_phase))`` for
the current cycle ``t`` after the last write; it follows the grant register (a write on
``col_gnt`` in ``t`` sets the value from its registered slip, ``s + 5 - R``, else the register
counts down by ``R`` to 0), so legality and the slip of a write in ``t`` come from flops and a
3-bit compare, beside the column counters. The slip travels with the grant in a 2-bit register
next to ``col_gnt_o`` and into ``col_issue_o``. With write CRC off the register stays 0, every slip
is 0, no row slot is blocked and ``ccd_l`` is unchanged: the schedule is the BL8 schedule, cycle
for cycle.

Row-slot constraints between activates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ACT means a bank-machine ACT or a maintenance ACT.

* ACT -> ACT, same rank: ``rrd_l`` in the same bank group, ``rrd_s`` in another. None across ranks.
* tFAW: of any five ACTs to one rank, granted in ``g1 < ... < g5``, ``g5 >= g1 + faw``.

Maintenance constraints, per rank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every rank ``r`` in the ``cs`` of a maintenance command. "Any command" is every command to
rank ``r``: bank-machine row and column commands and maintenance commands.

=================  ============================  ==============================================
A                  B                             distance
=================  ============================  ==============================================
REF                any command                   ``rfc``
ZQCL               any command                   ``zqinit`` when granted to the init port
                                                 (``ELB_MAINT_INIT``), else ``zqoper``
ZQCS               any command                   ``zqcs``
PDX                any command                   ``xp``
SRX                any row-slot command          ``xs``
SRX                column command                ``xsdll``
MRS                MRS                           ``mrd``
MRS                any command other than MRS    ``mod``
PDE, SRE, PDX,     PDE, SRE, PDX, SRX            ``cke``
SRX
any maintenance    maintenance command           2 (the cycle after a maintenance grant carries
command                                          no command to its ranks)
any maintenance    bank-machine command          3 (the bank machines see a maintenance
command                                          command on ``row_issue_o``, two cycles after
                                                 its grant)
=================  ============================  ==============================================

State conditions:

* A bank is *idle* when it is closed (no ACT since its last PRE, PREA, RDA or WRA, or since reset)
  and the precharge has completed: PRE or PREA -> ``rp``, RDA -> ``rda_act``, WRA -> ``wra_act``
  have elapsed (a PREA restarts ``rp`` for every bank of its ranks, open or not), and ``rc`` has
  elapsed since its last ACT (DDR4 tRC is also ACT to REF; with a slower timing set tRC exceeds
  tRAS + tRP, so a REF or SRE after PREA and tRP could otherwise come too early). After an RDA or
  WRA the precharge has also completed only ``rp`` after its internal precharge ``P``: the DDR4
  device starts the auto-precharge no earlier than tRAS after the ACT (tRAS lockout) and than the
  distances of the column commands since that ACT, so ``P = max(g, ACT + ras, RD' + rtp,
  WR' + wtp)`` over the RDA / WRA itself (granted in ``g``) and the bank's earlier column commands
  RD', WR' since its ACT. Taking the RDA / WRA itself into ``P`` (its ``rtp`` or ``wtp``, then
  ``rp``) reuses the precharge-allowed counter of the PREA rule. The bank machines keep their own,
  separately rounded auto-precharge bound (``doc/units/bank.rst``); the two may differ by a cycle
  or two, each never shorter than DDR4 needs.
* A rank is *idle* in cycle ``t`` when all its banks are idle and no command to it was granted in
  cycle ``t - 1`` (the grant registers show none).
* REF, MRS, ZQCL, ZQCS, SRE and PDE are granted only when every rank in ``cs`` is idle (PDE is
  precharge power-down only).
* A maintenance RD (MPR read of training) is granted like REF (its rank idle: every bank
  precharged, as MPR mode requires, no command in the cycle before; no blocking timer; ``mod``
  after the last MRS; no power-down or self-refresh) and also needs the column timer of SRX
  (``xsdll``). tRCD does not apply (no ACT in MPR mode). It loads no column counter: its source
  requests the next MPR read, and the MRS after the last one, only after the read burst is back,
  which is longer than every column distance. Its grant blocks the column grant of every rank
  in its cycle, so that the DFI interface never has two column commands in one cycle.
* PREA is granted only when, for every bank of the rank, ACT -> PREA ``ras`` from the bank's last
  ACT, and RD -> PREA ``rtp`` and WR -> PREA ``wtp`` from each column command since that ACT, have
  elapsed, and no ACT or column command to the rank was granted in the cycle before. RDA and WRA
  count as RD and WR here: the DDR4 standard times a precharge to a bank with a pending
  auto-precharge from the RDA or WRA (and tRAS from the ACT), so a bank closed by RDA or WRA holds
  a PREA back until those distances have elapsed. A bank closed by PRE or PREA has met them
  already; column commands before the bank's last ACT do not count. A maintenance PRE follows the
  same rule over its whole rank.
* A maintenance ACT addresses one rank, follows the ACT constraints above, needs its bank idle and
  no command to its rank granted in the cycle before, and is not affected by ``maint_stop_i``.
* PDE sets a rank's power-down state, PDX clears it; SRE sets the self-refresh state, SRX clears
  it. While either is set, only the matching exit (PDX or SRX) is granted to that rank; PDX and SRX
  are granted only in their state. A command with several ranks in ``cs`` (the PREA of the alert
  sequence) waits until none of them is in either state; the exit comes from the power-state
  manager, which the safety unit wakes for its sequence (``doc/units/safety.rst``, "Replay
  sequence", step 2). At reset no rank is in either state, every bank is idle and no timer runs.

Same cycle and stop rules
~~~~~~~~~~~~~~~~~~~~~~~~~

* A maintenance grant takes the row slot: no bank-machine row grant in that cycle. It also blocks
  the column grant to every rank in its ``cs`` in that cycle (a PREA, MRS or REF must not share a
  cycle with a column command of its rank; an MPR read blocks every rank). The bank-machine picks
  run beside the maintenance arbitration, not after it: in a cycle with a maintenance grant the
  row winner is dropped, and the column winner is dropped when it is to a blocked rank (the column
  slot then stays empty in that cycle, even if a column command of another rank was legal).
  Maintenance commands are rare (refresh, ZQ, power and init), so the lost slot costs no
  measurable rate, and the pick path does not wait for the maintenance arbitration.
* A bank-machine row command and a column command in the same cycle are always to different banks
  (each bank presents one command); DDR4 puts no constraint between them, so both are granted
  when each is legal by itself.
* ``maint_stop_i[s][r]``, ORed over ``s``: no ACT and no column grant to a bank of rank ``r``;
  bank-machine PRE stays allowed. A command granted before the stop rises completes. The safety
  monitor's stop (``ELB_MAINT_SAFETY``) is high while an alert sequence or a write-CRC retry runs
  and while its replay buffer or retention FIFO is near full (``doc/units/safety.rst``).
* ``act_block_i[r]``: no bank-machine ACT to rank ``r`` (a pending refresh); PRE and column
  commands continue. Maintenance ACTs (replay) are not blocked by it.
* Stale requests: a bank granted a command (row or column) in cycle ``t - 1`` gets no grant in
  ``t``: its request register of ``t`` was loaded in ``t - 1``, before the bank knew of the grant.
  The request the bank computes in the cycle its grant shows on ``row_gnt_o`` / ``col_gnt_o``
  knows it: none after a row or auto-precharge grant, and after an RD or WR a column request for
  the next candidate, never for the granted entry (``doc/units/bank.rst``, "Candidate rule" and
  request rule 1).

Not covered here
~~~~~~~~~~~~~~~~

tXPR after the first CKE rise (the init sequencer waits for it before its first command), tCKSRE
and tCKSRX around self-refresh (power unit), tRDPDEN and tWRPDEN (PDE requires idle banks instead),
tREFI and postponement (refresh unit), training timings (init), tPAR and the ALERT_n window
(safety). The per-bank timers of bank-machine commands are the bank machines'.

Priority
--------

Both picks use one pairwise order over the bank requests. For banks ``b`` and ``c`` with keys
(``real``, ``vic``, ``top``, ``hp``, ``ts``) from ``key_*_i`` of the cycle in which their requests
were registered,
and the type of their registered commands, ``b`` is ahead of ``c`` when, in this order:

1. ``real`` differs: the one with ``real`` = 1 (a policy precharge, ``real`` = 0, loses the row
   slot to every request that serves a candidate).
1a. ``vic`` differs (both ``real``): the one with ``vic`` = 1 (a victim-refresh ACT or PRE goes
   ahead of every request of the queues; victim requests have ``top`` = 0, ``hp`` = 0 and ``ts`` =
   0, so among themselves rules 4 and 5 decide).
1b. ``top`` differs (both ``real``), unless the top run guard is off (below): the one with
   ``top`` = 1 (a read of class HIGH or REG at insertion, as the transaction scheduler sets it;
   also for its PRE and ACT), so a high-priority read goes ahead of promoted reads and urgent
   writes of other banks, as in its own bank.
2. ``hp`` differs (both ``real``): the one with ``hp`` = 1 (``hp`` as the transaction scheduler
   sets it: a high-priority, promoted or regulated read, or an urgent write; also for its PRE and
   ACT).
3. ``ts`` differs (both ``real``): the older. ``x`` is older than ``y`` when ``(x - y) mod
   2**AGE_W >= 2**(AGE_W - 1)``; the order is computed for the pair with the lower index first
   and the reverse is its complement, so at exactly half the range the lower index is older.
4. type differs: PRE > ACT > RD > WR (RDA ranks as RD, WRA as WR).
5. the lower bank index.

Rules 1 to 3 (with 1a and 1b) are computed in stage 1 from the keys and registered (one "ahead" and one "equal" bit
per pair); rules 4 and 5 are applied in stage 2 from the registered commands. The row pick grants
the legal row request that is ahead of every other legal row request; the column pick does the
same among the legal column requests. When the live time stamps span half the range or more the
order may have no maximum; then the lowest-index legal request is granted, so a legal request is
always granted. If the transaction scheduler shortens its age key, the order is oldest-first
within the bound it states for that key; ties of the key fall to rules 4 and 5.

Bypass guard (column pick). Age order applies among legal requests, so an older column request that
waits on a turnaround (read to write, write to read, rank switch) could otherwise be passed forever
by a stream of younger commands that stay legal. A column request is *eligible* when it is valid and
its rank takes column commands now (not stopped, not blocked by maintenance timing, not granted in
the cycle before; the maintenance grant of the same cycle is not looked at); the *oldest eligible*
request is the eligible one ahead of all other eligible ones. A 5-bit count is incremented in every
cycle in which a column command is granted to another request while an oldest eligible request
exists, and cleared when the oldest eligible request is granted or none exists. When the count
reaches 16, only the bank that was the oldest eligible request in the previous cycle may receive a
column grant; no other column command issues, the distances run down, and it is granted within the
longest column distance. Eligibility has no column-distance term: a read that waits for its
write-to-read distance is eligible, and up to 16 column grants of other requests, writes that
restart the distance among them, pass it before the hold. While the top run guard is on, the oldest
eligible request is a top one whenever a top column request is eligible; while it is off, the oldest
by ``hp`` and age.

Top run guard. A count (reset 0) is incremented at each column grant of a top request while a
column request that is not top is eligible (``key_top`` registered with the request), and cleared
at a column grant of a request that is not top. At ``ELB_TOP_RUN_CMD`` = 16 (``elb_pkg``) rule 1b
is off (every ``key_top_i`` taken as 0 for the order of the next cycle, in both picks) until such
a grant. Top requests then rank by ``hp``, which they all have, and age: a request that is not top
and has ``hp`` waits for at most one run of 16 top column grants (plus the one order already
registered) and the older top requests each time it is passed; one without ``hp`` stays behind
every legal top request.

The row pick has no guard. A younger ACT to another bank group delays an older one by at most
``rrd_s``, after which both are legal together and the order decides (victim, ``top``, ``hp``,
then age), so nothing bounds the wait of a row request against a stream of legal row requests
ahead of it: victim refreshes, top requests, and ``hp`` ones when it has none.

Maintenance ports: the lowest index ``s`` with ``maint_valid_i[s]`` and a legal command is granted
(work-conserving fixed priority). A legal maintenance request always takes the row slot ahead of
bank-machine row commands. Maintenance requests enter at stage 2 directly: they are registered,
held requests of their sources and their legality comes from flops only, so ``maint_ready_o`` is
high in the cycle of the pick, as before; they then take the same grant and issue registers as the
bank commands, so every consumer of ``row_issue_o`` sees one command stream in grant order.

Microarchitecture
-----------------

Stage 1, loaded at the end of the request cycle ``q``:

* per bank, in the bank machine: the request register, ``valid`` (reset), ``cmd``, ``write``,
  ``hp``, ``ts``, ``entry`` (``doc/units/bank.rst``);
* per pair ``b < c``, in ``elb_cmd_order``: "``b`` ahead of ``c`` by the keys" and "keys equal"
  (``NB * (NB - 1)`` flops: 992 in ``vision_main``, 56 in ``dashcam_lite``), from ``key_real``,
  ``key_vic``, ``key_top`` (gated by the top run guard's registered count), ``key_hp`` and an
  ``AGE_W``-bit wrap-safe age compare of ``key_ts``; the top run guard's count and the ``key_top``
  of the registered requests (``NB`` flops). No path runs from the
  candidate through the bank machine's request logic into this compare: the keys are candidate
  fields selected by registered conditions.

Stage 2 (cycle ``q + 1``), from flops only (the request registers, the order flops, the timing
counters and grant registers, and the held maintenance requests):

1. Legality bits:

   * counters loaded from the grant registers, so a command granted in ``g`` loads them at the end
     of ``g + 1`` with ``max(v - 2, 0)`` (the maximum with the running value) and they count down to
     zero; a registered zero flag per counter is the "legal from the counters" bit;
   * a compare of each target (rank, bank group, class) with the grant registers, which blocks a
     target in ``g + 1`` when the command granted in ``g`` has ``v >= 2`` to it;
   * the ranks of a maintenance command granted in ``g`` take no bank-machine command in ``g + 1``
     (grant register) and ``g + 2`` (issue register);
   * a bank granted in ``g`` takes no grant in ``g + 1`` (registered one-hot copies of the winners).

   Column targets: one counter per (rank, bank group, RD or WR). ACT targets: one per (rank, bank
   group). tFAW: four counters per rank, loaded with ``faw - 2`` by each ACT in rotation; the next
   ACT waits on the oldest one, or on the next-oldest when an ACT was granted in the cycle before.
   Maintenance: per rank a 16-bit blocking counter for all commands (REF, ZQ, PDX, SRX), a 16-bit
   column counter (SRX), 8-bit MRS counters (``mod``, ``mrd``) and a CKE counter; per bank an open
   flag, a precharge-allowed counter (``ras`` loaded by an ACT, which replaces the running value;
   ``rtp`` and ``wtp`` by column commands, by maximum; cleared by PRE and PREA) and a 9-bit idle
   counter (``rp``; ``rda_act``, ``wra_act`` and, for the tRAS lockout, the precharge-allowed
   counter's new value plus ``rp``, so that ``P + rp`` up to ``253 + 255`` cycles is exact).
2. Per bank: ``legal[b] = bank_req_valid_i[b] & ok(class of cmd, rank, bank group) & !stop &
   !stale``.
3. The order of the pair: ``ahead[b][c] = key_ahead[b][c] | (key_equal[b][c] & type[b] >=
   type[c])`` for ``b < c``, ``ahead[c][b]`` its complement, with the 2-bit types decoded from the
   registered commands (rules 4 and 5).
4. Row and column winners (``elb_cmd_pick``): ``win[b] = legal[b] & AND over c != b of
   (!legal[c] | b ahead of c)``, one-hot by construction; the fallback and the oldest eligible
   column request from the same order.
5. Grant registers: ``row_gnt_o`` / ``col_gnt_o`` (``valid`` reset; ``cmd``, ``write``, ``bank``,
   ``entry`` loaded on a grant), and beside them an internal row-slot register in
   ``elb_row_issue_t`` form (maintenance fields, or the bank's ``cs``, ``bank``, ``bg``,
   ``ba``), which the timing modules read.

Grant cycle + 1: the pool reads of the transaction scheduler return ``row_rd_i`` / ``col_rd_i``
for the registered grants; the issue registers load ``row_issue_o`` (the ACT row from
``row_rd_i.addr.row``) and ``col_issue_o`` (``req`` = ``col_rd_i``).

Critical paths (``vision_main``): stage 1, candidate registers -> key select in the bank machine
-> ``AGE_W``-bit wrap-safe age compare -> order flop; stage 2, counters, request registers and
order flops -> legality and type order -> 32-input AND over the order row -> one-hot winner ->
index and entry select -> grant register; the pool read, grant register -> 64:1 select in the
transaction scheduler -> issue register. No counter update depends on a pick of the same cycle,
and no input of stage 2 depends combinationally on a candidate or an insertion.

Throughput
~~~~~~~~~~

One row-slot command and one column command per cycle. A constraint of value 1 never blocks, so
column commands to alternating bank groups of one rank at ``ccd_s`` = 1 (``vision_main``) are
granted back to back every cycle for as long as the bank machines present them: a bank is
granted at most every second cycle (the stale-request rule), so two banks in different bank groups
alternate, each with a request registered from its next candidate in its grant-seen cycle
(``doc/units/bank.rst``, "Candidate rule"), and no older column request of the other direction or
rank waits (the bypass guard then inserts the turnaround once per 16 passed-over grants at most).

Latency
~~~~~~~

From the bank machine's request cycle to the DFI pins: request computed and registered in ``q``,
stage-2 pick in ``q + 1``, grant register in ``q + 2``, issue register (the DFI command output
register) in ``q + 3``. For the isolated read to an idle bank the candidate appears in ``q`` (the
transaction scheduler's empty-bank fast path) and the bank registers the ACT request in that
cycle: the budget line "bank select, registered ACT request, pick and DFI output register" takes
3 core cycles (request register, grant register, issue register); the column command follows
``max(rcd, HIT_LAG + 1)`` after the ACT.

Reset and registers
~~~~~~~~~~~~~~~~~~~

All counters, flags, pointers, the stale bits and the grant and issue ``valid`` bits are reset;
the order bits are loaded every cycle and the grant and issue payloads on a grant, without reset.
``csr_i.tm`` is read every cycle; it changes only while the channel is quiesced.

Assertions
----------

At the end of ``elb_cmd_sched`` (not in synthesis), and in ``elb_cmd_issue_chk``:

* stage-2 winners and ``maint_ready_o`` one-hot or zero; each grant implies its registered
  request; no grant to a bank granted in the cycle before; a maintenance grant and a bank row
  grant never together; a maintenance grant implies no column grant to its ranks; no bank-machine
  command to the ranks of a maintenance command granted one or two cycles before; ``act_block_i``
  holds back bank ACTs.
* Maintenance handshake: valid held and request stable until ready.
* Bank requests: known commands only.
* The issued commands follow the grant registers of the cycle before, with the pool-read payload.
* Write-burst spacing: slip below ``R``, 0 for reads and with CRC off; consecutive writes at
  least 5 nCK apart on the phases with CRC on; no row-slot grant in the cycle after a write whose
  position reaches the next cycle's row phase.
* An independent checker keeps, from ``row_issue_o`` and ``col_issue_o`` and a cycle counter, the
  last issue times per (rank, bank group, class), the last four ACTs per rank and the maintenance
  history, and flags every violation of the column, ACT, tFAW and maintenance distances above,
  and, with write CRC on, two write bursts less than 5 nCK apart on the DFI phases.
