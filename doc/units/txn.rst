Transaction scheduler (``rtl/txn/``)
====================================

The transaction scheduler is the first level of the scheduler. It holds every queued granule
request in two pools of flop entries (``CFG.rd_pool`` reads, ``CFG.wr_pool`` writes: 64 / 32 in
``vision_main``, 8 / 8 in ``dashcam_lite``), keeps a logical queue per bank (a bank one-hot per
entry), maintains each entry's row-hit bit by event, orders accesses to the same
granule address (RAW forwarding or wait, WAR, WAW), and presents to each bank machine a registered
candidate in index form: the winning entry's index and a few bits, never the request itself. The
full entry is read from its pool only for the granted row command and the granted column command.
The per-bank pick follows the transaction-level scheduling of "Study on System Data Bandwidth for
Video and Vision Applications", section 3.3.2: source grouping (its limited temporal source
prioritized policy) with a programmable cap, or the first-ready, first-come-first-served baseline.

.. contents::
   :local:

Modules
-------

==========================  ======================================================================
module                      function
==========================  ======================================================================
``elb_txn_sched``           unit top: time-stamp counter, insertion select (internal or port
                            read, port write or write-back); connects the parts
``elb_txn_entries``         entry state: both pools, ordering, age monitors, forwarding, the
                            retirement vectors, eligibility and priority per entry
``elb_txn_select``          candidate stage: the two per-bank picks, the drain runs and the
                            candidate registers
``elb_txn_pool_rd``         pool read ports for the granted row and column commands, and the
                            granted column command's source for the grouping state
``elb_txn_status``          snoop, empty, pending ranks, write-timeout pulse, status
``elb_txn_pool``            one pool (instantiated for reads and for writes): entry fields,
                            bank one-hot and age key per entry, valid bits, free-entry select and
                            counters, insertion stage, row-hit and same-source bits by event,
                            same-bank matrix, ``elb_age_matrix``
``elb_txn_bank_state``      per-bank state kept from the issued commands: open-row table, last
                            served source, grouping run counter and mode, ``cap_hit_o``; the
                            decoded command events for the row-hit bits of the pools
``elb_txn_order``           insertion-time address compares against the other entries and the
                            dependency state: RAW (forward or wait), WAR, WAW, urgent writes
``elb_txn_bank_pick``       per-bank pick of one pool in two registered stages: level filter
                            (stage 1) and the first and next entry per bank as per-entry
                            one-hots (stage 2); one ``elb_txn_pick_entry`` per entry and one
                            ``elb_txn_pick_bank`` per bank
``elb_txn_pick_entry``      one entry of the pick: its level, its bank's best and second-best
                            level, the ``W1`` and ``W2`` tests of stage 2
``elb_txn_pick_bank``       one bank of the pick: levels present, eligible entries, entries of
                            another source
``elb_txn_top_guard``       the run counter per bank that turns the read pick's top level off
                            (section "Pick")
``elb_txn_drain``           write-drain runs (watermarks, run limits, read hold, drain request)
                            and the per-bank read/write choice (registered with stage 1)
``elb_txn_cand``            load stage: bank occupancy, empty-bank fast path with its row-hit
                            lookup, the per-entry choice of ``W1``, ``W2`` or ``W2``, ``W3`` and
                            the retirement mask; one ``elb_txn_cand_bank`` per bank
``elb_txn_cand_bank``       one bank's candidate and next-candidate registers: the read/write
                            select, the fast-path load and hold, the grouping-cap hide,
                            ``more_hits``, ``bank_hit_o``
``elb_txn_cand_take``       the field extraction of one loaded entry (candidate or next candidate)
                            over the entries of both pools, two per bank
``elb_txn_hit_cnt``         the queued row hits per bank (saturated at 3), recounted only for the
                            banks whose entries change their row-hit state in the cycle
``elb_txn_fwd``             selection of the next forwarded read and the ``fwd_*`` handshake
                            register
``elb_txn_age_mon``         age threshold monitor of the oldest unflagged entry of a pool (read
                            promotion, write aging, write timeout)
``elb_txn_rmw``             internal requests: read-modify-write state of the write entries, the
                            RMW read request, the scrub port, the write-back insertion, the
                            read-pool insertion slot of internal reads, RMW and write-back
                            counters and status
==========================  ======================================================================

Terms: ``NB`` banks, flat bank ``b = (rank * num_bg + bg) * banks_per_bg + ba``; ``NR`` ranks;
``RN = CFG.rd_pool``, ``WN = CFG.wr_pool``; an *entry* is a pool slot, read entry ``r`` or write
entry ``w``; the *address* of an entry is its ``elb_dram_addr_t`` (rank, bg, ba, row, granule
column), equal addresses are the same granule. The *source* of an entry is (pool, ``port``,
``id``): reads and writes of one AXI ID are different sources. "Cycle ``t``" means the core clock
cycle; a value "at ``t``" is the value of a register output during ``t``.

Interfaces
----------

Parameters: ``CFG``, ``req_t`` (``elb_req_t``), ``sched_req_t`` (``elb_sched_req_t``), ``cand_t``
(``elb_cand_t``), ``gnt_t`` (``elb_gnt_t``), ``col_issue_t``, ``row_issue_t``, ``fwd_req_t``,
``dram_addr_t``, ``rd_fill_t`` as the top passes them. Elaboration checks: ``elb_cfg_ok(CFG)``;
``rd_pool`` and ``wr_pool`` at least 4, ``wr_pool`` at most 63 (6-bit watermarks); ``ts_w``
between 6 and 17 (the age key keeps at least 2 bits); the
widths of ``dram_addr_t``, of the ``entry`` and ``ts`` fields of ``sched_req_t`` and ``cand_t``
and of the ``entry`` and ``bank`` fields of ``gnt_t`` match the configuration.

=======================  ===  ==========================  =========================================
port                     dir  type                        meaning
=======================  ===  ==========================  =========================================
``clk``, ``rst_n``       in   logic                       core clock, reset (active low, async)
``csr_i``                in   ``elb_csr_t``               ``sched.*`` (pick mode, group cap,
                                                          watermarks, drain limits, promotion,
                                                          forwarding), ``port.wr_timeout``
``ins_rd_valid_i``       in   logic                       read offered by the arbiter
``ins_rd_i``             in   ``req_t``                   the read granule request
``ins_rd_ready_o``       out  logic                       a read entry is free (registered)
``ins_wr_valid_i``       in   logic                       write offered by the arbiter
``ins_wr_i``             in   ``req_t``                   the write granule request
``ins_wr_ready_o``       out  logic                       a write entry is free (registered)
``rd_free_o``            out  ``[ENTRY_W:0]``             free read entries (registered)
``cand_valid_o[NB]``     out  logic                       bank ``b`` has a candidate (register)
``cand_o[NB]``           out  ``cand_t``                  the candidate in index form (register)
``cand_next_valid_o``    out  logic ``[NB]``              bank ``b`` has a next candidate
                                                          (register)
``cand_next_o[NB]``      out  ``cand_t``                  the next candidate (register)
``bank_hit_o[NB]``       out  logic                       a queued request hits the open row
                                                          (registered)
``row_rd_i``             in   ``gnt_t``                   granted row command in index form
                                                          (``row_gnt_o`` of the command scheduler)
``row_rd_o``             out  ``sched_req_t``             the row of the entry ``row_rd_i``
                                                          names (combinational)
``col_rd_i``             in   ``gnt_t``                   granted column command in index form
                                                          (``col_gnt_o``); retires its entry
``col_rd_o``             out  ``sched_req_t``             the entry ``col_rd_i`` names
                                                          (combinational)
``row_issue_i``          in   ``row_issue_t``             issued row-slot command (registered)
``col_issue_i``          in   ``col_issue_t``             issued column command (registered)
``fwd_valid_o``          out  logic                       forwarding request (valid/ready)
``fwd_o``                out  ``fwd_req_t``               write ``slot``, read ``port``,
                                                          ``buf_idx``
``fwd_ready_i``          in   logic                       data buffers take the forwarding
``snoop_valid_o``        out  logic                       one-cycle pulse per write inserted
``snoop_addr_o``         out  ``dram_addr_t``             its address
``drain_req_i``          in   logic                       force write drain (level)
``drain_o``              out  logic                       a write drain run is in progress
                                                          (registered)
``rank_pend_o[NR]``      out  logic                       some queued entry targets rank ``r``
                                                          (registered)
``empty_o``              out  logic                       both pools empty (registered)
``cap_hit_o``            out  logic                       one-cycle pulse: a grouping run reached
                                                          the cap while another source waits
``sts_o``                out  ``elb_sched_sts_t``         status for the register block
``flt_wr_timeout_o``     out  logic                       one-cycle pulse per timed-out write
``cnt_clr_i``            in   logic                       clear the RMW and write-back counters
``scrub_rd_valid_i``     in   logic                       scrub read request (valid/ready)
``scrub_rd_addr_i``      in   ``dram_addr_t``             granule to read
``scrub_rd_ready_o``     out  logic                       the scrub read enters the read pool
``scrub_done_valid_o``   out  logic                       one-cycle pulse: a scrub read's result
``scrub_done_ce_o``      out  logic                       ... the granule was CE (corrected)
``scrub_done_ue_o``      out  logic                       ... the granule was UE
``fill_valid_i``         in   logic                       decoded granule (ECC decoder output)
``fill_i``               in   ``rd_fill_t``               its ``src``, ``ce``, ``ue``
``rmw_arm_valid_o``      out  logic                       pulse: an RMW read entered the read pool
``rmw_arm_slot_o``       out  ``[WSLOT_W]``               its write's slot (to ``elb_ecc_rmw``)
``rmw_done_valid_i``     in   logic                       merge of slot ``rmw_done_slot_i`` is in
``rmw_done_slot_i``      in   ``[WSLOT_W]``               the SRAM (``elb_ecc_rmw``); ``ue``: the
``rmw_done_ue_i``        in   logic                       slot is poisoned
``rmw_retry_valid_i``    in   logic                       pulse: the RMW read of slot
``rmw_retry_slot_i``     in   ``[WSLOT_W]``               ``rmw_retry_slot_i`` was lost before a
                                                          fill of it was taken (``elb_ecc_rmw``)
``wb_valid_i``           in   logic                       write-back write offered (``elb_ecc_wb``)
``wb_addr_i``            in   ``dram_addr_t``             its granule
``wb_port_i``            in   ``[PORT_W]``                the port of the corrected read
``wb_stale_i``           in   logic                       a write of the granule was issued
                                                          while the write-back was held
``wb_slot_i``            in   ``[WSLOT_W]``               its slot, data written
``wb_ready_o``           out  logic                       the write-back enters the write pool
``wb_drop_o``            out  logic                       pulse: a write-back entry is dropped at its
``wb_drop_slot_o``       out  ``[WSLOT_W]``               insertion stage; its slot is to be freed
``rmw_sts_o``            out  ``elb_rmw_sts_t``           RMW and write-back counters and status
=======================  ===  ==========================  =========================================

The scheduler keeps its own open-row table; it takes no bank state from the bank machines.

Insertion
~~~~~~~~~

* A read is inserted in cycle ``k`` when ``ins_rd_valid_i & ins_rd_ready_o`` (the same for writes
  with ``ins_wr_*``). Both may happen in one cycle. The ready outputs are registers: ``1`` when at
  least one entry of the pool is free at the start of the cycle; they never depend on the valids.
  The offered request is sampled only in a transfer cycle, so the arbiter may change or withdraw an
  offer while ready is low.
* The inserted request takes the **lowest-index entry that is free at the start of cycle**
  ``k`` (an entry retired in ``k - 1`` is free in ``k``). Its fields (address, port, ``id``,
  ``buf_idx``, ``cls``, ``full``) and its time stamp ``now(k)`` are written at the end of ``k``; it
  is in the pool (valid) from ``k + 1``.
* Cycle ``k + 1`` is the entry's **insertion stage**: its row-hit and same-source bits are looked
  up in the bank state, and its address is compared with the other entries (section "Ordering");
  the results are registered at the end of ``k + 1``. During ``k + 1`` the entry is not eligible for
  the pick, except when it was inserted into an empty bank (see "Fast path").
* ``rd_free_o`` at ``t`` = number of read entries free at the start of ``t``, that is
  ``RN`` minus the entries valid at ``t``. ``ins_rd_ready_o = (rd_free_o != 0)``.
* Same-cycle order: a read and a write inserted in the same cycle are ordered **read first**; the
  write is the later access (the write may wait for the read, the read never waits for it).
* A read is high priority when ``cls`` is ``ELB_CLS_HIGH`` or ``ELB_CLS_REG`` at insertion (the
  regulated class of a port within its minimum-bandwidth reservation ranks with HIGH: ``cls >=
  HIGH``), or once promoted. Writes carry no class.

Candidates
~~~~~~~~~~

``cand_valid_o[b]`` / ``cand_o[b]`` is level information and is a register: the *candidate
register* ``C[b]`` of bank ``b`` (valid bit and the fields below), loaded at the end of every cycle
and driven by flop outputs only. No input of the unit reaches ``cand_valid_o`` or ``cand_o`` in
the same cycle; in particular a column grant on ``col_rd_i`` changes the candidate from the next
cycle. Nothing is read from the pools by index behind the register: every field is loaded with
it.

===============  ==============================================================================
field            value when loaded at the end of cycle ``t``
===============  ==============================================================================
``entry``        pool index of the entry (read pool when ``write`` = 0)
``write``        1: entry of the write pool, 0: of the read pool
``hp``           read: high priority (``cls`` HIGH or REG at insertion, or promoted); write:
                 urgent (a read waits for it, or aged); state at the start of ``t``
``top``          read: ``cls`` HIGH or REG at insertion (the pick's top level); write: 0
``row_hit``      the entry's row-hit bit after the events of ``t`` (its value at ``t + 1``); for
                 a fast-path load, the open-row table's answer for its address after the events
                 of ``t``
``more_hits``    the bank's queued row hits at the start of ``t`` (saturated at 3), less the
                 entry that ``col_rd_i`` retires in ``t`` when it is a hit, exceed the loaded
                 entry's own ``row_hit``; 0 for a fast-path load
``grp``          ``row_hit & same & mode run`` (``pick_mode`` = GROUPING, run below the cap;
                 state at the start of ``t``); 0 for a fast-path load
``ts``           the age key: the insertion time stamp ``now(k)[ts_w-1:0]`` with its low
                 ``AGE_LSB`` = 4 bits set to 0 (section "Age key")
===============  ==============================================================================

**Next candidate.** ``cand_next_valid_o[b]`` / ``cand_next_o[b]`` is a second register
``N[b]`` with the same fields: the entry that follows ``C[b]`` in the bank's pick order, loaded
together with ``C[b]`` (its ``write`` is ``C[b]``'s). It is what ``C[b]`` shows after a column
grant of ``C[b]``'s entry. ``N[b]`` is valid only with ``C[b]``, never names ``C[b]``'s entry, is
invalid after a fast-path load and during the fast-path hold, and is hidden by the grouping-cap
rule as it applies after a grant of ``C[b]`` (timing rule 6). Its ``more_hits`` counts the hits
beyond both entries (``C[b]`` is granted first); its ``grp`` assumes that grant. Its ``ts``,
``hp`` and ``top`` are not its own: they are ``C[b]``'s age key, ``hp`` and ``top``, loaded with
them. The entry of ``N[b]`` is never older than
``C[b]``'s except where the pick order is not the age order (levels), and ``N[b]`` serves only
the one request a bank machine forms in the cycle of ``C[b]``'s grant; from the next cycle
``C[b]`` shows the entry with its own key. So the command scheduler sees that request with the
previous candidate's age and priority for one cycle, and none of them is extracted for ``N``.

**Interface rule.** In a cycle in which the bank machine of bank ``b`` sees its own column grant
(``col_gnt`` for bank ``b``, the value the scheduler sees on ``col_rd_i``), ``C[b]`` may still
show the granted entry; the bank machine does not use its candidate in that cycle. After an RD or
WR it may use ``N[b]`` instead, when ``cand_next_valid_o[b]`` is 1 and ``N[b]`` does not name the
granted entry (the pick may have reordered the bank between the request and the grant, so the
granted entry can be ``N[b]``'s). ``N[b]`` is meant for that cycle only. From the next cycle on
``C[b]`` never shows the granted entry (until the entry is allocated again). Every entry shown by
``C[b]`` or ``N[b]`` in a cycle ``q`` stays valid and eligible until a column grant names it: only
a grant (retirement) ends an entry's eligibility (section "Hazards").

Where the candidate comes from. ``C[b]`` is loaded, first rule that applies:

1. **Fast path** (insertion into an empty bank, rule 3 below): the inserted request.
2. **Fast-path hold**: in the two cycles after a fast-path load, ``C[b]`` keeps its value
   (the pick does not see the entry yet), except that its valid bit is cleared when an event of
   the open-row table hits bank ``b`` in that cycle (ACT or PRE of the bank, PREA, REF or SRE of
   its rank, RDA or WRA of the bank): the candidate is hidden until the pick reloads it.
3. **Pick**: the pick's result for the bank (section "Pick"), from the pool the bank's read/write
   choice names: ``C[b]`` = its first entry ``W1`` and ``N[b]`` = its second ``W2``, or, when
   the bank had a column grant in ``t`` or ``t - 1``, ``C[b]`` = ``W2`` and ``N[b]`` = its third
   entry ``W3`` (the next candidate moves up; the pick's result of ``t`` was computed before
   those grants, and column grants of one bank are at least 2 cycles apart, so at most one of
   them is not in it). An entry retired in ``t`` or ``t - 1`` is never loaded; the register
   then has no entry until the pick has seen the retirement. A loaded entry is hidden (valid bit
   0) when the grouping-cap rule (timing rule 6) applies.

Fields of each loaded entry are taken once, by a one-hot AND-OR over the entries of the bank, from
per-entry bits kept in the form the register needs (age key, row hit after the events of the
cycle, same source, ``hp``, ``top``, ``prio``); the index is encoded from the same one-hot. Each
bank extracts two entries per cycle (``C`` and ``N``) from each pool, ``N`` without the age key,
``hp`` and ``top``; a write's ``hp`` is its ``prio`` and is not extracted apart, its ``top`` is 0.

Events that change a shown candidate and how the register follows them (``e`` = the event cycle;
"reload" = rule 3 at the end of a cycle, with the state of that cycle):

=======================================  ========================================================
event (cycle ``e``)                      candidate register
=======================================  ========================================================
column grant of the shown entry          shows it in ``e`` (ignored by the bank machine); loads
(retirement)                             ``W2`` at the end of ``e`` and ``e + 1``, the pick's
                                         result without the entry from ``e + 2``
column grant of another entry of the     as above; an entry named by the grant is never loaded
bank                                     after ``e``
forwarding transfer, dropped write-back  not a candidate (never eligible)
ACT, PRE, PREA, REF, SRE, RDA, WRA of    ``row_hit`` reloaded with the value after the event at
the bank (open-row table events)         the end of ``e`` (shown from ``e + 1``); during a
                                         fast-path hold the candidate is hidden instead until
                                         the pick loads it (timing rule 3)
promotion, write aging, urgency          ``hp`` reloaded from ``e + 2`` (flag set at the end of
                                         ``e``); the pick order follows from ``e + 4``
top level of the bank off or on again    the pick order follows from ``e + 4`` (the guard's
(grant in ``e``, section "Pick")         register is set at the end of ``e``)
grant of a source (same-source bits)     ``grp`` and the cap hide follow from the state of
                                         ``e + 1`` (reload at the end of ``e + 1``); in ``e``
                                         itself the cap hide uses the grant (rule 6)
new better entry, read/write choice,     the pick's result follows from ``e + 4`` (stage 1 sees
drain phase, grouping mode, RMW merge    the state of ``e + 1``)
(a write becomes eligible)
RMW lock taken (partial write inserted)  never a candidate while in *need* or *wait*
=======================================  ========================================================

No event makes a candidate that is eligible ineligible except its retirement: dependencies are
only set in an entry's insertion stage, and an entry is only eligible after it (section
"Hazards"). So the register never shows an ineligible entry except the granted one in its grant
cycle.

Timing rules (``g`` = a cycle in which ``col_rd_i`` shows a column command for entry ``E`` of bank
``b``):

1. In cycle ``g``, ``cand_o[b]`` may show ``E``; from ``g + 1`` on it never shows ``E`` (until the
   entry is allocated again).
2. **Rate.** ``N[b]`` in cycle ``g`` names the entry that ``C[b]`` shows in ``g + 1`` and ``g +
   2`` (the pick's ``W2`` of the result the loads of ``g - 1`` and ``g`` use, unless the cap rule
   hides it there or the pick's order changed), and ``N[b]`` in ``g + 1`` and ``g + 2`` names the
   one after it (``W3``); from ``g + 3`` the loads use the pick's result computed without ``E``.
   So with a bank machine that requests ``N[b]`` in the cycle it sees its grant (its request
   registered as stage 1 of the command scheduler, granted in the next cycle, the grant seen one
   cycle later) a bank whose best pick level holds three or more eligible entries of the chosen
   pool (or two there and more at the second-best level) takes a column command every 2 core
   cycles, the ``tCCD_L`` of ``vision_main``; ``dashcam_lite`` has ``tCCD_L`` of 3 core cycles.
   Banks in different bank groups alternate at one column command per core cycle. A ``W3`` behind
   one entry of the best level and one of the second-best is not formed: such a bank gets its
   third column command one cycle later.
3. **Empty-bank fast path.** A request inserted in cycle ``k`` into bank ``b`` that has no valid
   entry in either pool (entries that a column grant retires in ``k`` count as gone; a read
   forwarded or a write-back dropped in ``k`` still counts) is loaded into ``C[b]`` at the end
   of ``k``, so ``cand_valid_o[b] = 1`` in ``k + 1``, and stays in ``k + 2`` and ``k + 3`` (unless
   retired, or hidden by an open-row event of its bank in ``k + 1`` or ``k + 2``), when the
   read/write rule admits it: a read when the scheduler is not draining, or no write is eligible,
   or the read is high priority; a write when draining or when no read is eligible (both as seen
   at ``k``), and no read is inserted into the same bank in ``k``. Its ``row_hit`` is the open-row
   table's answer for its address after the events of ``k``; ``hp`` and ``top`` are the read's
   class (HIGH or REG), 0 for a write; ``more_hits`` and ``grp`` are 0. From ``k + 4`` the pick shows it.
4. Otherwise a newly inserted entry can be the candidate from ``k + 5`` (insertion stage in
   ``k + 1``, stage 1 in ``k + 2``, stage 2 in ``k + 3``, load in ``k + 4``), or from ``k + 4``
   when it was inserted into an empty bank but the read/write rule did not admit the fast path.
5. Any other change (a new better entry, a promotion, a row-hit or same-source change after an
   issued command, a change of the read/write choice, a grouping mode change) shows in ``C[b]``
   at most 4 cycles after the event cycle; ``row_hit`` of the loaded entry follows the open-row
   events from the next cycle, ``hp`` and ``grp`` from the second.
6. **Grouping cap.** The entry loaded into ``C[b]`` by rule 3 is hidden (``cand_valid_o[b]`` = 0
   for that load) when ``pick_mode`` = GROUPING with ``group_cap != 0``, the entry is not
   ``prio``, and:

   * in a cycle without a column grant in bank ``b``: the entry belongs to the bank's
     last-served source, an entry of another source in the same pool of the bank is eligible
     (source as (pool, ``port``, ``id``)), and the run has reached the cap (mode *capped*);
   * in the cycle of a column grant in bank ``b`` that continues the run (the granted entry is of
     the last-served source): as above, with the run counted after the grant (mode *capped*, or
     the run one below the cap);
   * in the cycle of a column grant in bank ``b`` of another source ``G`` with ``group_cap`` = 1:
     the entry is not of the bank's last-served source before the grant (it may be of ``G``; the
     rule hides it for this one load, as the source ``G`` is not compared).

   The entry loaded into ``N[b]`` is hidden by the same rule as it stands after a grant of
   ``C[b]``'s entry: when ``C[b]``'s entry is of the last-served source, by the second case (an
   entry of that source, with the run one below the cap or capped, while another source is
   eligible); otherwise, with ``group_cap`` = 1, when it is not of the last-served source.

   The pick sees the new mode two cycles after the grant; until it shows another source the bank
   may have no candidate (at most 4 cycles). So no source gets more than ``group_cap``
   consecutive column grants in a bank while an entry of another source is eligible there.

Bank state
~~~~~~~~~~

``elb_txn_bank_state`` keeps, per bank, from the issued commands:

* **Open-row table** (open bit and row; ``NB x (row_w + 1)`` flops), used only for the
  insertion-stage lookup of the row-hit bit. Updates at the end of cycle ``t`` from
  ``row_issue_i`` / ``col_issue_i`` of ``t``: ACT (also maintenance) opens the bank of ``cs``,
  ``bg``, ``ba`` with row ``a[row_w-1:0]``; PRE closes that bank; PREA, REF, SRE close every bank
  of the ranks in ``cs``; RDA and WRA close the command's bank.
* **Last-served source**: valid bit and source (pool, port, id) of the last column grant of the
  bank, from ``col_rd_i`` and its pool read ``col_rd_o`` (``id`` from the entry) in the grant
  cycle. Reset: no source.
* **Grouping run counter** ``run[b]`` (8 bits, saturating): at a column grant of source ``S`` it
  becomes ``run + 1`` if ``S`` is the last-served source, else 1. Reset 0.
* **Mode** per bank: *run* when ``pick_mode`` = GROUPING, ``group_cap != 0`` and ``run < cap``;
  *capped* when ``pick_mode`` = GROUPING, ``group_cap != 0`` and ``run >= cap``; *off* otherwise
  (FR-FCFS). The mode bits are registers: in cycle ``t`` they reflect the grants up to ``t - 1``
  and the register values of ``t - 1``.
* ``cap_hit_o``: registered, high in ``g + 1`` for a column grant in ``g`` in GROUPING mode with
  ``group_cap != 0`` after which ``run`` equals ``group_cap`` exactly, when another source waits
  in the bank: an entry of the granted pool and bank, valid in ``g``, not retired in ``g``, not in
  its insertion stage, not in forwarding mode, of another source. At most one pulse per cycle
  (one column grant per cycle).

``bank_hit_o[b]`` at ``t``: some entry valid at ``t``, of bank ``b``, not in forwarding mode, has
its row-hit bit set at ``t``. An entry inserted in ``k`` contributes from ``k + 2``.

The queued row hits of a bank (``bank_hit_o``, ``more_hits`` of the candidates and of the pool
read ports) are one register per bank, the count of such entries saturated at 3
(``elb_txn_hit_cnt``). A bank's count can change only in a cycle with one of five events, and each
event names one bank: the ACT of the cycle (it sets the bits of its bank), the column grant (its
entry retires; a granted write also ends the forwarding mode of the reads that forward from it,
which have its address), the insertion stage of each pool (the entry's first row-hit bit; a dropped
write-back retires there) and the forwarding transfer (its read retires). For each of the five the
count of its bank is taken from the next-state bits of all entries (a bank compare per entry and a
saturating count); a bank closed by an open-row event and named by none of them takes 0; every other
bank keeps its count. The value is the one a count of every bank in every cycle gives (an assertion
compares the two in simulation), with five count trees instead of ``NB``.

Pool read ports
~~~~~~~~~~~~~~~

``row_rd_o`` / ``col_rd_o`` are combinational reads of the entry named by ``row_rd_i`` /
``col_rd_i`` (pool by ``write``, index ``entry``): one N:1 select per pool and a 2:1 select, for
each port. The command scheduler registers them (its ``row_issue_o`` / ``col_issue_o``). Every field
of ``col_rd_o`` is filled: ``write``, ``entry`` from the grant; ``hp`` (as in ``cand_o``),
``port``, ``buf_idx``, ``ts``, ``src``, ``addr`` from the entry; ``more_hits`` = some other entry of
the grant's bank has its row-hit bit set (state at the start of the cycle). ``row_rd_o`` carries
``write`` and ``entry`` from the grant and ``addr.row`` from the entry; its other fields are 0: the
command scheduler uses ``row_rd_o`` for ACT (its row) only and ignores it for other row commands
and maintenance grants, so the row port selects one field. The reads are defined whatever
``valid`` says; they name an entry's content only while that entry is valid (the grant names a
valid entry by the interface rule).

Retirement
~~~~~~~~~~

* ``col_rd_i.valid`` with ``cmd`` RD, RDA, WR or WRA retires entry ``col_rd_i.entry`` of the pool
  given by ``col_rd_i.write``: the entry is free from the next cycle (``rd_free_o``, ready and the
  lowest-free select see it then). The write-data slot is read and freed by the DFI write path.
* A forwarding transfer (``fwd_valid_o & fwd_ready_i``) retires its read entry.
* Column commands of one bank are issued in the order the bank machine receives the candidates;
  the pool keeps no other order. ``col_issue_i`` (one cycle after ``col_rd_i``) is used only for the
  row-hit and open-row events of RDA and WRA.
* Interface rule: ``col_rd_i`` names a valid entry of bank ``col_rd_i.bank`` that has no ordering
  dependency (a read not waiting, not in forwarding mode; a write without WAW wait or WAR hold),
  and no bank gets column grants in two consecutive cycles (tCCD_L is at least 2 core cycles).

Forwarding, snoop, empty, pending ranks, fault
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``fwd_valid_o`` / ``fwd_o`` / ``fwd_ready_i``: valid/ready; the valid is held and the payload
  stable until the transfer. ``fwd_o.slot`` = ``buf_idx`` of the write the read forwards from,
  ``fwd_o.port`` / ``fwd_o.buf_idx`` = the read's port and return-buffer index. The read entry
  retires at the transfer and never goes to DRAM. Forwarding is raised only while the write has
  not retired: ``fwd_o`` is loaded in a cycle at or before the write's ``col_rd_i`` cycle, so the
  request is up no later than the cycle after that grant, before the write's ``col_issue_i``; the
  data buffers serve a waiting request in the cycle the write path reads the slot (their piggyback
  rule), so the slot cannot be freed under it.
* ``snoop_valid_o`` / ``snoop_addr_o`` in cycle ``k + 1`` for the write inserted in ``k`` (a
  register), one pulse per write.
* ``empty_o`` at ``t``: no valid entry in either pool at ``t``. An insertion in ``k`` clears it
  from ``k + 1``; the last retirement in ``t`` sets it from ``t + 1``.
* ``rank_pend_o[r]`` at ``t``: some entry of either pool valid at ``t`` targets rank ``r``.
* ``flt_wr_timeout_o``: a one-cycle pulse for each write entry whose age reaches
  ``csr.port.wr_timeout`` (``!= 0``) while it is in the pool: see "Age monitors".
* ``sts_o``: ``drain`` (= ``drain_o``), ``rd_used`` and ``wr_used`` (valid entries of each pool at
  ``t``), read as register ``SCHED_STATUS``.

Pipeline and timing
-------------------

==================  ===========================================================================
stage               work (cycle relative to the insertion handshake ``k``)
==================  ===========================================================================
insert (``k``)      free-entry index (register) selects the entry; fields, stamp and the bank
                    one-hot written; fast path loads ``C`` of an empty bank
insertion stage     row-hit lookup in the open-row table and same-source lookup in the
(``k + 1``)         last-served table, each with event correction; address compares (RAW, WAR,
                    WAW); same-bank matrix row written at allocation
pick stage 1        eligibility -> pick level per entry -> per-bank ORs of the six level masks
                    -> best and second-best non-empty level per bank -> ``sel1_q``, ``sel2_q``
                    (per entry); per-bank read/write choice -> ``choose_q`` (per bank)
pick stage 2        per entry, in parallel: the entries of its bank ahead of it in the pick
                    order, counted to 3 -> ``W1``, ``W2``, ``W3`` -> ``w1_q``, ``w2_q``,
                    ``w3_q`` (one-hot per bank, per entry); ``choose_q`` delayed
load stage          per entry: ``W2`` and ``W3`` where its bank had a column grant in this or
                    the previous cycle, else ``W1`` and ``W2``, without the entries retired in
                    this or the previous cycle -> per bank and register one one-hot AND-OR per
                    field (index, age key, row hit, same source, ``hp``, ``top``, ``prio``) ->
                    read/write select -> grouping-cap hide -> ``C``, ``N``
==================  ===========================================================================

Logic depth (estimates; the measured paths are in the README) in ``vision_main``
(``RN = 64``, ``NB = 32``):

* Stage 2: ``sel1_q`` AND the registered same-bank pair bit AND (for an entry of ``sel1_q``) the
  age-matrix pair bit -> a 64-input count tree saturated at 3 -> AND with the entry's own bits
  -> register: about 18 levels.
* Stage 1: retirement decode -> eligibility -> level masks (the top level after the entry's
  32-input AND-OR of its bank's top-level guard, in parallel with the mode bits) -> per-bank
  64-input ORs -> best and second-best encode over six levels -> per-entry 32-input AND-OR of its
  bank's level selects: about 17 levels.
* Load: ``col_rd_i`` (register) -> bank compare per entry -> ``W1``/``W2`` select and retirement
  mask of the cycle (the previous cycle's retirements are masked at the stage-2 register) ->
  AND with the bank's membership and read/write choice -> 96-input AND-OR per field over both
  pools -> hide -> register: about 14 levels; the row-hit field adds the ACT row compare of
  ``row_issue_i`` (a register) before the AND-OR, without the valid mask (a loaded entry is never
  one retired in the cycle). Eligibility masks only the column grant's retirement (a forwarded
  read or a dropped write-back is never eligible), so the insertion-stage compares stay out of
  stage 1.
* Row-hit counts: the next-state row-hit bits of the entries not in their insertion stage and not
  on ``fwd_o`` (registers, the granted command, the ACT row compare) -> bank compare per slot ->
  96-input saturating count tree -> add of the three late bits (the insertion-stage entries, whose
  bits wait for the RAW and WAW compares and the write-back drop, and the read on ``fwd_o``,
  whose bit waits for ``fwd_ready_i``) -> slot select -> register.
* Candidate to bank machine: flop outputs only.
* Pool read ports: ``col_rd_i`` -> 64:1 and 32:1 selects -> 2:1: about 9 levels; the
  last-served-source update and the same-source event compare follow it (about 16 levels).
* Insert: ``ins_rd_i`` (combinational from the arbiter) -> bank compare and a per-bank row compare
  with the open-row table -> occupancy AND -> fast-path load of ``C``: about 8 levels after the
  arbiter.

No path searches the pools per bank: every per-bank result is an AND-OR over one mask, and the
only per-cycle compares are against the issued or granted command (hit and source events,
retirement) and for the one entry in its insertion stage.

Area drivers (no structure is entries x banks x payload width): the bank one-hot per entry
(``N * NB`` flops), the per-bank level ORs and per-entry level selects (``NB * N * 9``), the
stage-2 trees (``N * N`` per pool), the two field extractions per bank over both pools at the
load (``NB * (RN + WN) * (2 * idx_w + ts_w - AGE_LSB + 8)`` AND-OR inputs, the index at half
weight; no age key and ``hp`` for the next candidate; ``top`` adds ``NB * RN``), the top-level
run counters (``NB * 4`` flops), the five row-hit count trees (``5 * (RN + WN)``), the age
matrix and the same-bank matrix (``N * (N - 1) / 2`` flops each), the two pool read ports, and
the WAR hold (``RN * WN`` decode terms).

Structure for synthesis: the pick and the candidate registers are built from one module per
entry (``elb_txn_pick_entry``) and one per bank (``elb_txn_pick_bank``, ``elb_txn_cand_bank``).
The synthesis flow keeps the hierarchy, so its technology mapping works on many small modules of
a few thousand cells each instead of one module holding the whole pick of a pool.

Throughput: one read and one write insertion per cycle; one retirement per cycle by ``col_rd_i``
plus one forwarding transfer; every bank's candidate re-evaluated every cycle.

Pick
----

Eligibility (pick stage 1, per entry, at cycle ``t``):

* read ``r``: valid, not in its insertion stage (unless inserted into an empty bank), no RAW
  dependency (neither waiting nor forwarding), not presented on ``fwd_o``, not retired in ``t``;
* write ``w``: valid, not in its insertion stage (unless inserted into an empty bank), no WAW
  dependency, not held by a read (WAR), not retired in ``t``, not a read-modify-write in *need* or
  *wait* (section "Read-modify-write"); a partial write is never inserted through the empty-bank
  fast path.

Priority bit (``prio``): read: high priority (``cls`` HIGH or REG, or promoted), the read holds a
later write (WAR), or it is an RMW read; write: urgent (a read waits for it, or aged, see below).
Top bit (``top``): a read whose ``cls`` at insertion is HIGH or REG (such a read is also
``prio``); never a write.

Per entry the pick level is the first that applies (``same`` = the entry's source is its bank's
last-served source, ``hit`` = its row-hit bit, the mode is its bank's, ``off`` = the bank's top
level is off, below):

=====  ===================  =====================  ======================
level  mode *run*           mode *capped*          mode *off* (FR-FCFS)
=====  ===================  =====================  ======================
0      ``top & !off``       ``top & !off``         ``top & !off``
1      ``prio``             ``prio``               ``prio``
2      ``hit & same``       ``hit & !same``        (none)
3      (none)               ``!same``              (none)
4      ``hit``              ``hit``                ``hit``
5      any                  any                    any
=====  ===================  =====================  ======================

**Top-level guard** (``elb_txn_top_guard``). Per bank a run counter (reset 0) counts the column
grants of top reads of the bank made while another ``prio`` entry of the bank is eligible (a read
at level 1, or an urgent write; stage-1 state of the grant cycle); a column grant of any other
entry of the bank sets it to 0; other grants leave it. When it reaches ``ELB_TOP_RUN_BANK`` = 8
(``elb_pkg``) the bank's top level is *off* from the next cycle until such a grant: its top reads
rank at level 1 with the other ``prio`` entries, oldest first, and the read/write choice no longer
puts them ahead of an urgent write. Since the pick follows the guard within 4 cycles (timing rule
5) and column grants of a bank are at least 2 cycles apart, at most ``ELB_TOP_RUN_BANK + 2``
consecutive column grants of top reads pass an eligible level-1 read or urgent write of the bank.
The lag is the same at the end of an *episode* (the top level off): the candidates shown in the
three cycles after the grant that clears the counter still follow the order without the top
level, so up to two more column grants of that order follow, ``tm.ccd_l`` apart in the row of
the first (or a PRE in their place): up to three other entries per episode. An episode
shows an urgent write first (read/write choice), so the guard does not bound the wait of a level-1
read in a bank that keeps urgent writes eligible.

Per bank and pool the pick takes the eligible entries of the lowest level present in the bank,
and among them the oldest (insertion order, from the pool's ``elb_age_matrix``, masked by the
registered same-bank matrix).
In words:

1. reads of class HIGH or REG at insertion, the oldest first: their own order, which for a
   port's sequential reads of one row is also the row order; a row-hit preference among them
   would let a stream of high-priority hits pass an older high-priority miss without bound;
2. promoted reads, reads holding a write, read-modify-write reads, urgent writes (and the top
   reads of a bank whose top level is off): the oldest first (not the row hit), so that a
   promoted read cannot be passed indefinitely by hits; levels 0 and 1 stand outside the grouping
   cap;
3. *grouping run* (``pick_mode`` = GROUPING, run below the cap): the oldest row hit of the bank's
   last-served source;
4. *grouping capped* (run at or above the cap): the other sources first, their row hits ahead,
   so that no source gets more than ``group_cap`` consecutive column grants in a bank while an
   eligible entry of another source waits there (items 1 and 2 excepted); when only the run's
   source is eligible, it continues;
5. then the oldest row hit, then the oldest entry (FR-FCFS).

Next entries ``W2`` and ``W3``: the second and third entry of the bank in the pick order, where
the order takes the entries of the best level oldest first, then those of the second-best
non-empty level oldest first. ``W2`` is the second-oldest entry of the best level if it holds two
or more entries in the bank, else the oldest entry of the second-best level; ``W3`` is the
third-oldest entry of the best level if it holds three or more, else the oldest entry of the
second-best level when the best holds exactly two (when the best level holds one entry, no
``W3`` is formed). ``W2`` and ``W3`` are what the registers load after a column grant in the
bank (section "Candidates"), before the pick has seen the grant. The pick does not look ahead
over the grouping state: after a grant that reaches the cap, ``W2`` may be of the run's source
and is then hidden by the cap rule until the pick shows another source.

Stage 1 registers ``sel1_q`` (eligible entries at the bank's best level) and ``sel2_q`` (at its
second-best non-empty level) per entry, and the per-bank read/write choice. Stage 2 registers the
one-hot ``w1_q``, ``w2_q`` and ``w3_q`` per entry, in parallel from ``sel1_q``, ``sel2_q`` and
the registered pair matrices by one count of the entries ahead (saturated at 3): an entry is
``W1`` when it is in ``sel1_q`` and no older entry of its bank is; ``W2`` (``W3``) when it is in
``sel1_q`` with exactly one (two) older ``sel1_q`` entries of its bank, or in ``sel2_q`` with
exactly one (two) ``sel1_q`` entries and no older ``sel2_q`` entry in its bank. The load stage
takes them with the corrections of section "Candidates" (rule 3 of the candidate sources): the
pick's result of a cycle is two cycles older than the load, so the entries retired in the load
cycle and the one before are masked there, and after a grant in the bank ``W2`` and ``W3`` stand
in for ``W1`` and ``W2``.

Read/write choice and drain runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Watermark state ``wm``: set when ``wr_hi_wm != 0`` and the number of valid writes is at least
``wr_hi_wm``, cleared when it is at most ``wr_lo_wm``. Software keeps ``wr_lo_wm < wr_hi_wm``;
``wr_hi_wm = 0`` disables the watermark drain.

The drain state has three phases (registers, one cycle behind the counts they use):

* **read**: no run. A run starts (``drain_o`` rises in the next cycle) when ``drain_req_i`` is high,
  or when ``wm`` is set.
* **drain** (``drain_o`` = 1): a run. Per run the scheduler counts the write column grants
  (``col_rd_i`` with ``write``) in ``run_wr`` and the cycles in which some normal read is
  eligible (a read without ``prio``, seen one cycle late) in ``rd_wait``; both start at 0 in the
  first cycle of the run. The run ends (``drain_o`` is 0 from the next cycle) in the cycle when
  ``drain_req_i`` is low and one of: ``wm`` is cleared; ``SCHED_DRAIN.MAX_WRITES != 0`` and
  ``run_wr`` including this cycle's grant reaches it; ``SCHED_DRAIN.RD_WAIT != 0`` and
  ``rd_wait`` including this cycle reaches it. While ``drain_req_i`` is high the limits
  do not end the run (refresh, self-refresh and quiesce need the writes drained).
* **hold**: after a run ended by a limit, the reads valid at its end (not in forwarding mode) are
  kept in a snapshot; no new run starts until every one of them has retired or ``drain_req_i``
  rises. Then the phase is read again (a run may start in the next cycle if ``wm`` is still set).
  A run ended by the watermark goes to read directly.

Per bank (stage 1, registered in ``choose_q``), with ``RE`` = some eligible read in the whole read
pool, ``WE`` = some eligible write in the write pool:

====================  ==========================================================================
phase                 the bank shows, first rule that applies
====================  ==========================================================================
read, hold            1. a read of the bank, when a top read of the bank is eligible at level 0;
                      2. an urgent write of the bank; 3. a read of the bank; 4. a write of the
                      bank, when ``RE`` = 0 (opportunistic write: no read eligible anywhere)
drain                 1. a read of the bank, when a top read of the bank is eligible at level 0;
                      2. an urgent write of the bank; 3. a read with ``prio`` (high priority,
                      promoted, or holding a write); 4. a write of the bank; 5. a read of the
                      bank, when ``WE`` = 0
====================  ==========================================================================

The opportunistic rule is global (no eligible read in the pool), so reads and writes are not
interleaved across banks while reads are pending; the command scheduler pays a bus turnaround only
for urgent writes, for high-priority reads during a drain and at run boundaries.

**Read-wait bound.** Let ``T = RD_WAIT != 0`` and ``drain_req_i`` low. A normal read that is
eligible from cycle ``e`` on during a run is counted from ``e + 1``, so the run ends at the latest
in cycle ``e + T`` and ``drain_o`` is 0 from ``e + T + 1``; stage 1 registers the read/write
choice in that cycle, stage 2 takes the winners in the next and the load stage loads the
candidates in the one after, so the read's bank shows reads (or an urgent write) from ``e + T +
4`` at the latest. The read is in the hold snapshot, so no further run delays it. What the run
adds to the read's wait in this unit is therefore at most ``T + 4`` core cycles; after that the
command scheduler may still issue the write column commands already requested by bank machines
before the switch (at most one per bank) and then the write-to-read turnaround (``tm.wtr_l``).
With ``MAX_WRITES = M != 0`` a run ends with its ``M``-th write column grant, so the run adds at
most the time of ``M`` write grants plus the same 4 cycles. The top-level test
``drain_read_wait`` checks the worst latency of a normal read, with writes offered continuously
above the low watermark, against its latency without writes plus ``T + 3 + NB * tm.ccd_s +
tm.wtr_l``, one cycle below this bound. The bound is for whole-granule writes; the read of a
read-modify-write is a prio read and is not covered.

**Wait of a high-priority read.** Let ``R`` be a top read of bank ``b`` (``cls`` HIGH or REG at
insertion), eligible from cycle ``e``, ``H`` the top reads of bank ``b`` inserted before ``R`` and
not yet granted and ``H_o`` those of other banks. A read that waits for a write by RAW is not
eligible before that write's column grant; a read that forwards does not go to DRAM. In its bank
``R`` waits only for:

* the ``H`` older top reads (level 0, oldest first);
* the entries of the guard's episodes ("Top-level guard"): up to three per episode, in at most
  ``E = 1 + floor(H / K)`` episodes, ``K`` = ``ELB_TOP_RUN_BANK``, the first when the run had
  reached ``K`` before ``e``;
* the command the bank machine had requested for the candidate shown before ``R``; ``R`` is
  shown within 4 cycles of becoming the bank's first entry (timing rule 5; from ``e + 4`` at the
  latest when it is first at ``e``), and the bank then requests its commands
  (``doc/units/bank.rst``, "Request rule"), a PRE when the open row is another.

Drain runs, urgent writes, promoted reads and read-modify-write reads add nothing else in the bank:
while ``R`` is eligible at level 0 its bank shows reads in every phase and ``R`` is ahead of them.
The commands of an episode's entries are not top: in the command pick (``doc/units/cmd.rst``,
"Priority") they rank behind every top request while the command scheduler's top run guard is on,
and by ``hp`` and age among the others, with ``hp`` = 0 for a read holding a write and a
read-modify-write read (unless promoted). The rules bound their wait only by the requests ahead of
them; the chain below counts them at the bank's timers. ``R``'s PRE, ACT and RD rank behind victim
refreshes, maintenance and the older top requests, and while the command scheduler's top run guard
is off behind the older ``hp`` requests; a read that waits for its write-to-read distance is
eligible there, and up to 16 other column grants pass it (bypass guard), writes that restart the
distance among them.

Chain, for a port whose reads of a bank follow one row (a raster read: every older top read of
the bank is a row hit after the first), with ``C = 1 + floor((H + H_o) / ELB_TOP_RUN_CMD)``
episodes of the command scheduler's top run guard, ``A = 1 + E`` ACTs of ``R``'s row (an episode
after a top read of the row closes it), ``t_row = max(tm.rc, tm.rcd + tm.wtp + tm.rp)`` and
``t_wr = tm.wtr_l`` (the write-to-read distance), in core cycles of ``vision_main`` (DDR4-3200,
the timing registers' reset values, ``doc/registers.rst``: ``t_row`` 23, ``tm.ccd_l`` 2,
``tm.ccd_s`` 1, ``tm.faw`` 9, ``t_wr`` 8) for a display port with four 256-byte bursts outstanding
under the reset address map (``H <= 3`` per bank: a burst puts one granule into each bank group;
``H_o <= 15``; ``E = 1``, ``C = 2``, ``A = 2``):

===  ================================================  ==============================  =========
row  term                                              source                          cycles
===  ================================================  ==============================  =========
1    isolated read to an idle bank: the sum of the     architecture, "Latency          29
     rows, 18, and tRCD + CL, 11                       budget"
2    candidate of a bank with queued entries from      timing rules 3 and 4            4
     ``k + 5``, not ``k + 1``
3    row cycles of bank ``b`` before ``R``'s row is    ``doc/units/bank.rst``, state   69
     opened the last time: the command before ``R``;   table
     per episode the entry's row and ``R``'s row it
     closed: ``(1 + 2E) t_row``
4    the two more grants per episode:                  "Top-level guard"               4
     ``2E tm.ccd_l``
5    the older top reads of ``R``'s row:               cmd, column constraints         6
     ``H tm.ccd_l``
6    four-activate window per ACT after ``e``:         cmd, row-slot constraints       27
     ``(1 + 2E) tm.faw``
7    older top column requests of other banks:         cmd, "Priority" rules 1b, 3     15
     ``H_o tm.ccd_s``
8    two other column grants per episode of the        cmd, "Priority", top run guard  4
     command scheduler's top run guard: ``2C``
9    column grants passing the first read after each   cmd, "Priority", bypass guard;  480
     ACT of ``R``'s row and each episode of row 8,     WR -> RD
     each within ``t_wr - 1`` of the one before:
     ``(A + C) (16 (t_wr - 1) + t_wr)``
10   the port's other granules ahead on R: 12 of the   ``doc/units/dbuf.rst``,         19.2
     three other bursts, 2 ``aclk`` (1.6) each; older  ordering rules 2 and 4
     ones of one ID are bounded by this chain from
     their own, earlier AR handshakes
sum                                                                                    657
===  ================================================  ==============================  =========

With the passing writes granted ``tm.ccd_s`` apart (a write stream) row 9 is 4 x 24 and the sum
273. Both are above the requirement's 250 core cycles (one refresh excepted), which stays the
target: these rules do not show it. A refresh of ``R``'s rank is the one excepted; a ZQCS of
``R``'s rank adds its stop, the PREA after the commands granted before it, tRP and tZQCS (1 +
``max(tm.ras, tm.wtp) + tm.rp + tm.zqcs`` = 52, ``doc/units/refresh.rst``, "Operation
sequencer") and opens ``R``'s row again (rows 6 and 9 once more and ``tm.rcd``: 134); each
maintenance command of the other rank takes one row slot.

No bound follows from these rules for:

* a write to a granule of ``R``, queued before ``R``: ``R`` waits for its column grant by RAW
  (for a partial write also for its read-modify-write read, requested for the lowest-numbered
  write in *need* first, and its merge) or forwards from it;
* reads of other ports of class HIGH or REG at insertion, or boosted to HIGH
  (``doc/units/arb.rst``): they are top reads, so ``H`` and ``H_o`` are not bounded by ``R``'s
  port;
* requests of other banks ahead of an episode's entry in the command pick (``hp`` ones when its
  ``hp`` is 0, older ``hp`` ones otherwise): the row pick has no guard, and the bypass guard serves
  only the oldest eligible request;
* a granule of ``R``'s port that finds no free read entry: more of the port's granules outstanding
  than ``RD_HP_RESERVE``, reserved entries taken by read-modify-write reads (they need only a free
  entry) or the last free entry kept for them (section "Read-modify-write");
* controller-update windows (PREA, 16 cycles of settle, ``CTRLUPD_TIME`` up to ``MAX`` and beyond
  it while the acknowledge is held), PHY updates (the PHY's time), more than one ZQCS of ``R``'s
  rank in one wait, and victim refreshes, which rank ahead of every top request.

The chain assumes: ``QOS_CLASS`` maps the display's AxQOS, and no other port's, to HIGH;
``QOS_REG_RD.EN`` = 0 for the other ports and ``QOS_INTF_CTRL.EN`` = 0; ``RD_HP_RESERVE`` at
least the display's outstanding granules (16 above; reset 2); ``CTRLUPD_INTERVAL`` = 0 and no PHY
update; ``ZQCS_INTERVAL`` = 0 or one ZQCS per wait; ``RHM_CTRL.EN`` = 0; ``DFI_CTRL.WR_CRC_EN`` =
0 (with it every distance from a write is one core cycle longer); the display's R ready high.
``SCHED_PROMOTE``, ``SCHED_DRAIN`` and the page policy enter only through the terms above. The
chain is derived from the rules of this section and of the command scheduler, not proved;
``display_latency``, ``display_latency_pw`` and ``display_latency_bank`` measure the latency.

Drain request: ``drain_req_i`` = 1 (refresh, self-refresh, quiesce) puts the scheduler in a run
while it is high; with no eligible write left, reads continue (rule 5).

Promotion and aging
~~~~~~~~~~~~~~~~~~~

* Read promotion: a read whose age reaches ``csr.sched.promote_cycles`` (``!= 0``) becomes
  high priority for good (``cand.hp`` = 1, level 1 of the pick).
* Write aging: a write whose age reaches ``csr.sched.promote_cycles`` (``!= 0``) becomes urgent.
  This bounds the wait of a write below the high watermark while reads keep arriving.
* With ``promote_cycles = 0`` neither happens; a write then waits for a run, for an idle read
  pool or for a read that needs it.

Ordering
--------

Accesses to one granule address are performed in pool-insertion order (architecture "Ordering
and consistency"). The compares run once per insertion, in the insertion stage of the entry, and
the result is kept as dependency state that clears when the blocking entry retires.

RAW (read ``R`` in its insertion stage ``k + 1``): the matching writes are the valid writes with
the same address, excluding writes inserted in cycle ``k`` (ordered after ``R``) and writes retired
in ``k + 1`` (their column command is granted, so a later DRAM read sees their data). If there is
none, ``R`` has no dependency. Otherwise let ``W`` be the youngest matching write:

* ``W.full = 1`` and ``csr.sched.fwd_en``: ``R`` is in **forwarding mode** with ``W``; it is never
  a DRAM candidate. ``elb_txn_fwd`` presents the oldest forwarding-mode read whose write is not
  retiring in that cycle on ``fwd_o`` (payload ``slot = W.buf_idx``); the transfer retires ``R``.
* otherwise ``R`` **waits** for ``W``; every matching write is marked **urgent** (so the writes of
  that address, which issue in order, are preferred in their banks until they have issued).

When ``W`` retires (``col_rd_i``) the dependency clears at the end of that cycle: a waiting read
becomes eligible; a read in forwarding mode that is not on ``fwd_o`` becomes a normal DRAM read
(the DRAM then holds ``W``'s data: the read's column command is granted later than ``W``'s, and
column commands issue in grant order). A read already on ``fwd_o`` stays there until its transfer.

WAR (write ``W`` in its insertion stage): every valid read with the same address, not retired in
that cycle and not yet holding a write, now holds ``W`` (a pointer from the read to ``W``). ``W``
is not eligible while any valid read holds it. Reads that already hold an earlier write of that
address are covered through WAW. Reads inserted in the same cycle as ``W`` are included (read
first).

WAW (write ``W`` in its insertion stage): ``W`` waits for the youngest other valid write with the
same address that is not retired in that cycle; the dependency clears when that write retires.
Writes of one address therefore issue in insertion order, each after its predecessor's column
command.

Hazards
~~~~~~~

* **Dependencies only point to older entries** (inserted earlier, or the read of the same cycle),
  so the dependency graph has no cycle; the oldest entry of any chain is eligible, and the rules
  above show it: urgent writes in every phase, WAR-holding reads as ``prio`` while draining.
* **New entries are ineligible** in their insertion stage because their dependencies are being
  computed. Only an entry inserted into an empty bank is eligible then: no other entry of its bank
  exists, so it cannot have a dependency (same address implies same bank), and a write inserted
  with a read of the same bank in the same cycle is never treated as such.
* **A forwarded read against its write.** The write is not held by forwarding. ``fwd_o`` is loaded
  only with a read whose write has not retired up to and including the load cycle; the write
  path's slot read (with free) follows the write's column command and serves a still-waiting
  forwarding request (data buffers' piggyback rule). A forwarding-mode read not yet presented
  falls back to DRAM when its write retires.
* **Entry reuse.** An entry retired in ``t`` can be allocated in ``t + 1``; all dependency pointers
  to it are cleared at the end of ``t`` (RAW, WAW) or disappear with the read's valid bit (WAR),
  and every insertion-stage compare that sets a pointer excludes entries retired in its cycle, so
  no pointer ever names a reused entry (the write-back drop sets none and includes them). ``col_issue_i`` of ``t + 1`` carries the retired request's own fields (the
  command scheduler registered them from ``col_rd_o`` in ``t``), so a reuse in ``t + 1`` does not
  disturb its events.
* **Row-hit lookup against a same-cycle command.** The insertion stage applies the ACT, PRE, PREA,
  REF, SRE or auto-precharge shown in its cycle on top of the open-row table, the same update the
  valid entries get in that cycle; the same-source lookup applies the column grant of its cycle.
* **Candidate against retirement.** Entries retired in ``t`` are excluded from stage 1 in ``t``;
  the load stage in ``t`` masks the entries retired in ``t`` and ``t - 1`` (the two retirements
  its stage-1 result has not seen), so an entry retired in ``t - 1`` whose index is allocated
  again in ``t`` is never loaded from a stale result; after a grant in the bank the next entry
  ``W2`` is loaded in ``t`` and ``t + 1``. The candidate register shows the granted entry in the
  grant cycle only, where the bank machine ignores it (interface rule). A fast-path candidate
  cannot be retired before its load's third cycle (its bank machine's request is registered and
  granted two cycles later).
* **Row-hit bits against the bank machine.** The row-hit bits follow an ACT at the end of the
  cycle it shows on ``row_issue_i``, two cycles after its grant; the candidate register loads the
  bit after the events of its cycle, so ``cand_o.row_hit`` follows the ACT from the cycle after
  it shows on ``row_issue_i`` (three cycles after the grant, four after the pick), as before the
  candidate was a register. The bank machine issues no column command within tRCD of the ACT,
  which is longer, so it never acts on a stale bit after an ACT. After a PRE the bank machine
  knows the bank is closed from its own grant. A fast-path candidate held in the two cycles after
  its load is hidden by any open-row event of its bank, so it never shows a stale row hit.
* **Candidate against a new WAR hold.** A write is held only by reads of earlier or the same
  insertion cycle, and only from its own insertion stage, before it can be eligible.

Internal requests (``elb_txn_rmw``)
-----------------------------------

Read sources
~~~~~~~~~~~~

Every read entry carries a source ``src`` (``elb_pkg::elb_src_e``): ``ELB_SRC_PORT`` for reads of
the port arbiter, ``ELB_SRC_RMW`` for the internal read of a read-modify-write, ``ELB_SRC_SCRUB``
for a patrol scrub read. ``src`` goes with the entry into ``col_rd_o`` and so
through the command scheduler, the safety replay buffer, the DFI in-flight FIFO and the ECC
decoder (``elb_sched_req_t.src``, ``elb_rd_raw_t.src``, ``elb_rd_fill_t.src``). The data of an
internal read never enters a port's return buffer, and the safety monitor releases no return-
buffer entry for it. Internal reads have class ``LOW`` (an escalated scrub read ``NORMAL``). An RMW read has the ``port`` and ``id``
of its write and ``buf_idx`` = the write's slot, so the statistics and the interference monitor
count its column command with the write's port; a scrub read has ``port`` = 0, ``id`` = 0 and
``buf_idx`` = 0. In the grouping state an internal read counts as the source (read pool, its
``port``, its ``id``). Write entries carry ``src`` ``ELB_SRC_PORT`` or ``ELB_SRC_WB`` (a
write-back, with the ``port`` of the read it corrects, 0 for a scrub read).

Internal reads are exempt from the RAW rule: their insertion stage makes no dependency and no
forwarding (an internal read is never forwarded, so a port's return buffer never sees its data).
They are subject to WAR like any read: a write inserted after an internal read of its address
waits for that read's column command.

Read-pool insertion slot
~~~~~~~~~~~~~~~~~~~~~~~~

Internal reads enter the read pool through the same insertion port as port reads, in a cycle
reserved for them one cycle ahead: a register ``intl_slot`` is set at the end of cycle ``t - 1``
when an RMW read request is pending, or when a scrub read is requested, not taken in ``t - 1``,
and either (lowest priority) no port read was offered in ``t - 1`` and more than
``csr.port.rd_hp_reserve`` read entries are free, or (escalated, below) more than
``rd_hp_reserve`` read entries stay free after the insertion of ``t - 1``. In cycle ``t``
``ins_rd_ready_o`` = ``rd_ready & !intl_slot`` (still a register function), and an internal
insertion happens when ``intl_slot & rd_ready``: the RMW request if one is pending, else the scrub
read; an escalated scrub read goes before a pending RMW request. The scrub read enters only while
more than ``rd_hp_reserve`` entries are free in cycle ``t`` (``scrub_rd_ready_o`` =
``intl_slot & rd_ready & (rd_free > rd_hp_reserve) & (!rmw_pending | escalated)``, registers
only). A port read is therefore delayed by at most one cycle per internal read. A scrub read
that is not escalated never takes a cycle in which a port read was waiting; no scrub read takes a
reserved high-priority entry.

Scrub escalation (``csr.scrub.age_limit`` = ``L``, 0 = off): a counter of the cycles the offered
scrub read has waited (cleared when no read is offered and when it is taken) makes the read
*escalated* once it reaches ``L``, that is from the ``L``-th cycle after the offer on. An escalated
scrub read claims the slot as above even while port reads are offered, has class ``NORMAL`` (in the
pool it ranks as every normal read, never ``prio``), and while exactly ``rd_hp_reserve + 1`` entries
are free ``ins_rd_ready_o`` is also low, so that the last entry outside the reserve goes to it
and not to a port read offered in the same cycle; high-priority port reads still take the reserved
entries. An escalated read is inserted at the latest one cycle after the first cycle (from its
escalation on) with more than ``rd_hp_reserve`` free entries; the scrub pass bound that follows is
in ``doc/units/ecc.rst``, "Escalation and the pass bound". With ``L`` = 0 a scrub read may wait
indefinitely under a steady port read load (best effort).

While some partial write is not merged (*need*, *wait*, or behind an older write of its
granule), ``ins_rd_ready_o`` is also low when exactly one read entry is free: the last entry is
kept from port reads, for an RMW read (a scrub read may take it; it never waits on a write). Without it, port reads that wait for an unmerged write (RAW) could fill the
read pool and block the RMW read that the write needs (a deadlock); a write in *wait* counts
because its RMW read can be lost and requested again (below, "Lost RMW read"). The rule depends
on registers only.

Read-modify-write
~~~~~~~~~~~~~~~~~

A write entry inserted with ``full`` = 0 is a read-modify-write. States of a write entry:

==========  ===================================================================================
state       meaning and transition
==========  ===================================================================================
*need*      partial, no RMW read yet. The entry is not eligible for the pick. It may request
            its RMW read once it is past its insertion stage and has no WAW dependency (every
            older write of its granule has had its column command granted, so the DRAM read sees
            their data).
*wait*      its RMW read (source ``ELB_SRC_RMW``, address = the write's, ``buf_idx`` = the
            write's slot) is in the read pool or in flight; not eligible. Entered in the cycle of
            the RMW read's insertion (``rmw_arm_valid_o`` pulses with the slot). Back to *need*
            from the cycle after ``rmw_retry_valid_i`` names the entry's slot: the read was lost
            (below).
*merged*    ``rmw_done_valid_i`` named the entry's slot: ``full`` is set, the entry is an ordinary
            full write from the next cycle (eligible by the normal rules; RAW forwarding from its
            slot is allowed for reads inserted after this point).
==========  ===================================================================================

RMW read request: among the write entries in *need*, the lowest-numbered one is loaded into a
request register (address, slot, entry) when the register is empty or its request was inserted in
this cycle, and while fewer than ``ELB_RMW_MAX`` = 4 entries are in *wait*. The register holds the
request until its insertion. The entry in the register is not chosen again.

Lock. The write entry is the lock: it stays in the write pool, not eligible, from its insertion
until its merged column command. Reads of the granule inserted meanwhile find it by the RAW rule
and wait (it is not ``full``), or, once it is *merged*, may forward from the merged slot; writes
of the granule inserted meanwhile wait for it by WAW. A port read is never forwarded from an
unmerged slot. The lock is on the address, not the bank: refresh, precharge and other commands of
the bank may come between the RMW read and the write.

Dependencies of the RMW read: it has none (exempt from RAW, so it does not wait for its own write)
and it is ``prio`` (like a read holding a write), so a drain run does not hold it back. A write of
the granule inserted after it waits for its column command (WAR) and behind its write (WAW).

Throughput. RMWs of different granules overlap: up to ``ELB_RMW_MAX`` = 4 RMW reads may be
queued or in flight (and their merges pending) at once, in any banks; the merged writes then
issue by the normal rules, so several partial writes are in *merged* state at once. Per RMW to an
open row with idle queues, the core cycles from the write's insertion to its merged write's column
grant are: insertion stage 1, request register 1, RMW read insertion 1 and its empty-bank
candidate 1, bank request and command pick 2, read issue to data ``(col_phase + rddata_en) / R +
tphy_rdlat`` (about 8 in ``vision_main``, model default), read-data align 1 and decode 2
(``ELB_DEC_LAT``), merge 4, candidate of the merged write 4 (stage 1, stage 2, load, shown), pick
2: about 28 core cycles, so with 4 in flight at most about one RMW per 7 core cycles to open rows.
These figures are the design's estimate; ``rmw_mix`` measures them.

Lost RMW read. An RMW read that leaves the safety monitor's replay buffer with its data lost
(every read of the buffer at an uncorrectable stop, a read the DFI read watchdog declared lost
included; ``doc/units/safety.rst``, "Replay sequence", step 7) while no fill of it was taken for
the merge is reported by the merge pipeline (``rmw_retry_valid_i``, ``doc/units/ecc.rst``,
"Arming"), and its write returns to *need*: it requests its RMW read again by the rule above, the
read waits in the read pool while issue is stopped and issues after the new init, and the write
then merges and issues like the other requests queued at the stop. Only that event re-arms an
entry: an RMW read still in the read pool at the stop was never issued, is not in the replay
buffer, and keeps its write in *wait* until it issues after the init. A read whose fill was
taken before the stop keeps its merge; its write is not retried. Port reads of the granule
inserted behind the write keep waiting for it (RAW) and issue after its merged column command.

Uncorrectable RMW read. The merge poisons the slot (``doc/units/ecc.rst``, "Poison");
``rmw_done_ue_i`` counts it (``RMW_UE_CNT``); the write then issues normally and writes the poison
pattern. B was posted at insertion; the ECC_UE fault and the error log record report the error.

Scrub port
~~~~~~~~~~

``scrub_rd_valid_i`` / ``scrub_rd_addr_i`` / ``scrub_rd_ready_o``: valid/ready, valid held with a
stable address until ready; one granule read of source ``ELB_SRC_SCRUB`` at the lowest priority
until it escalates (insertion slot rule above; class ``LOW``, ``NORMAL`` when escalated; never
``prio``). ``scrub_done_valid_o`` pulses for one
cycle with ``scrub_done_ce_o`` / ``scrub_done_ue_o`` (the decoder's granule class; both 0 for a
clean granule, never both 1) in the cycle ``fill_valid_i`` shows a scrub result, that is in the
issue order of the scrub reads. At the top level ``fill_valid_i`` / ``fill_i`` carry the ECC
unit's reported results (``rep_valid_o`` / ``rep_o``: one per scrub read, once its delivery is
final, ``doc/units/ecc.rst``, "Reporting once"), not the decoder's fills. A scrub read that is CE is
written back (below). The patrol scrubber (``elb_ecc_scrub``) connects here (top level, section
"ECC patrol scrubber").

Write-back requester
~~~~~~~~~~~~~~~~~~~~

``wb_valid_i`` / ``wb_addr_i`` / ``wb_slot_i`` / ``wb_ready_o`` from ``elb_ecc_wb``: a write of
source ``ELB_SRC_WB`` with ``full`` = 1, ``port`` = ``wb_port_i`` (the corrected read's port, 0
for a scrub read), ``id`` = 0, ``buf_idx`` = the slot. It is
inserted into the write pool in a cycle without a port write offered (``ins_wr_valid_i`` = 0),
with the insertion-ready of the pool: ``wb_ready_o = wr_ready & !ins_wr_valid_i`` (the write-back
has the lowest priority at the write insertion). Its insertion stage runs the WAW compare: if a
valid older write with the same address is in the pool (queued, or retiring by its column grant
in that cycle: it issues first), or a write of the address was granted in the cycle of the
transfer, or ``wb_stale_i`` was set at the transfer, the write-back is **dropped**: the entry is
retired in its insertion stage (never eligible), ``wb_drop_o`` pulses with its slot, which the
data buffers free, and ``WB_DROP_CNT`` counts it. Otherwise it is a normal full write
(``WB_CNT`` counts it). A write inserted after it waits for it (WAW), so it never overwrites a
newer write.

Row-hit and same-source bits
----------------------------

Per entry, ``hit`` = the entry's row is the open row of its bank. Events of cycle ``t`` (applied at
the end of ``t`` to every valid entry and to the entry in its insertion stage):

========================================================  =====================================
event                                                     entries and new value
========================================================  =====================================
``row_issue_i`` ACT (also maintenance)                    rank in ``cs``, same ``bg``, ``ba``:
                                                          ``hit = (row == a[row_w-1:0])``
``row_issue_i`` PRE                                       rank in ``cs``, same ``bg``, ``ba``: 0
``row_issue_i`` PREA, REF, SRE                            rank in ``cs``: 0
``col_issue_i`` RDA, WRA                                  the command's bank: 0
other commands                                            unchanged
========================================================  =====================================

The insertion stage's value before the events is the open-row table's ``open[b] & row[b] ==
row``. No per-cycle search across banks: the only compare is of the ACT's row with each entry's
row, in the cycle of the ACT.

Per entry, ``same`` = the entry's source is its bank's last-served source. Event of cycle ``t``:
a column grant on ``col_rd_i`` for bank ``b`` with source ``S``: every entry of bank ``b`` gets
``same = (source == S)``. The insertion-stage value is the last-served table's answer for the
entry's bank, with the grant of its cycle applied.

Age monitors
------------

``elb_txn_age_mon`` checks the oldest valid entry of a pool that is not yet flagged (age-matrix
query) against a threshold, one entry per cycle: stage A selects it and registers its stamp;
stage B computes ``age = now - stamp`` (modulo the stamp width) and flags it when ``age >=
threshold``. Stage A skips the entry in stage B, so it alternates between the two oldest unflagged
entries until the oldest is flagged. Flags are cleared when the entry is allocated.

For an entry inserted in ``k`` and a threshold ``T`` (constant, ``!= 0``), the flag is set at the
end of cycle ``k + T`` or ``k + T + 1``; an entry that retires before ``k + T`` is never flagged;
one still in the pool in ``k + T + 1`` always is. Entries with simultaneous deadlines (after a
threshold change) are flagged one per cycle.

===================  =====  =====================  =================  ==========================
monitor              pool   threshold              stamp bits         effect of the flag
===================  =====  =====================  =================  ==========================
promotion            read   ``promote_cycles``     ``max(ts_w, 13)``  high priority (in stage 1
                                                                      from the next cycle, in
                                                                      ``cand.hp`` from the second)
write aging          write  ``promote_cycles``     ``max(ts_w, 17)``  urgent
write timeout        write  ``port.wr_timeout``    ``max(ts_w, 17)``  ``flt_wr_timeout_o`` pulse
                                                                      in the cycle after the flag
===================  =====  =====================  =================  ==========================

The stamps are the low bits of one free-running counter ``now`` (17 bits or ``ts_w``, the larger),
reset to 0; ``sched_req_t.ts`` (the pool read ports) is its low ``ts_w`` bits. While a monitor is
off (threshold 0) the ages of unflagged entries may wrap; when it is switched on, an entry older
than the stamp range is found at most one range later.

Age key
~~~~~~~

``cand.ts`` keeps the width ``ts_w`` of ``elb_cand_t`` and ``elb_bank_req_t``; it carries the
stamp's bits ``ts_w - 1`` down to ``AGE_LSB`` = 4 and zeros below, so only ``ts_w - 4`` bits (8
in both configurations) are extracted per bank. The command scheduler's wrap-safe compare of the
full field (older when ``(ts_a - ts_b) mod 2**ts_w >= 2**(ts_w - 1)``) then compares these key
bits wrap-safe, since the zero low bits never borrow. For two candidates inserted ``d`` cycles
apart the order is the insertion order when ``16 <= d < 2**(ts_w - 1) - 16`` (``d`` from 16 to
2,031 cycles); closer than 16 cycles they may compare equal (then the command scheduler's type
and bank-index order decides); at ``2**(ts_w - 1) - 16`` cycles or more apart the order may
invert. Within one bank the pick itself orders by the age matrix, exactly. A bank machine's
policy precharge, which carries the full ``ts_now`` (``ts_w`` bits), still compares as younger
than or equal to every candidate of the same 16-cycle slot.

Registers
---------

==========================  =====================================================================
register field              use
==========================  =====================================================================
``SCHED_CTRL.PICK_MODE``    0 = FR-FCFS (levels of mode *off*), 1 = source grouping
``SCHED_GROUP.CAP``         grouping cap: consecutive column grants of one source in a bank
                            before the fallback; 0 = no grouping run (FR-FCFS)
``SCHED_WM.HI``, ``.LO``    write-drain watermarks
``SCHED_DRAIN.MAX_WRITES``  write column grants per drain run, 0 = no limit
``SCHED_DRAIN.RD_WAIT``     cycles a normal read may wait in a run, 0 = no limit
``SCHED_PROMOTE.CYCLES``    promotion and write-aging threshold, 0 = off
``SCHED_CTRL.FWD_EN``       read forwarding from the write data SRAM
``SCHED_STATUS``            ``DRAIN``, ``RD_USED``, ``WR_USED`` (read only)
==========================  =====================================================================

A change of ``PICK_MODE`` or ``CAP`` takes effect in the pick from the next cycle (candidates
follow within 4 cycles); the run counters keep counting in every mode.

Reset
-----

Reset: every entry free (``rd_free_o = RN``, both readies 1 from the first cycle after reset), all
dependency, hit, same-source and flag bits 0, no candidate, open-row table all closed, no
last-served source, run counters 0, drain phase read, ``now = 0``, ``fwd_valid_o``,
``snoop_valid_o``, ``cap_hit_o``, ``flt_wr_timeout_o``, ``drain_o``, ``rank_pend_o`` 0,
``empty_o`` 1. Entry fields, stamps, bank one-hots, candidate fields and the pair matrices are
data registers without reset, written at allocation and load, and never read while their valid
bit is 0.

Error cases
-----------

No fault except the write timeout. The following are interface violations, caught by assertions in
simulation; in hardware their effect is as stated:

* ``col_rd_i`` names an entry that is not valid, or a read in forwarding mode or with a
  dependency: the entry (if valid) is retired; ordering of that address is then not guaranteed.
* ``col_rd_i.bank`` differs from the named entry's bank: the grouping state of the named bank is
  updated with the entry's source.
* Column grants to one bank in consecutive cycles: the load after the second grant may find
  ``W2`` retired and show no candidate for up to two cycles; the cap rule may show one entry of
  the run's source beyond the cap.
* ``fwd_ready_i`` without ``fwd_valid_o``: ignored.
* Register values: ``wr_lo_wm >= wr_hi_wm`` makes the watermark run stop as soon as it starts
  (each cycle it is re-entered while the count stays at or above ``wr_hi_wm``); ``wr_hi_wm >
  wr_pool`` disables the watermark drain in effect; changes of ``promote_cycles`` or
  ``wr_timeout`` apply to the next checks (flags already set stay).

Assertions
----------

At the end of each module (not in synthesis):

* ``elb_txn_sched``: ``rd_free_o`` equals the number of invalid read entries; ``empty_o`` equals
  both pools empty; a retired entry is valid; ``col_rd_i`` never retires a read in forwarding mode
  or with a dependency, nor a write with a WAW wait or WAR hold; ``col_rd_i.bank`` is the entry's
  bank; every candidate shown is a valid entry of its bank and of the pool given by ``write``, not
  in its insertion stage unless inserted into an empty bank, and never an entry retired in the
  cycle before; a shown read candidate that is not being granted has no dependency; a shown write
  candidate that is not being granted has no WAW dependency and no WAR hold; ``snoop_valid_o``
  follows a write insertion; ``fwd`` handshake (valid held, payload stable until ready);
  ``rank_pend_o`` and ``empty_o`` agree.
* ``elb_txn_pool``: the free count matches the valid bits; the insertion index is free; retired
  entries are valid; one-hot insertion-stage vector; the same-bank matrix agrees with the bank
  fields of valid entries.
* ``elb_txn_bank_state``: ``cap_hit_o`` only in GROUPING mode; no bank is in the *run* and the
  *capped* mode at once.
* ``elb_txn_order``: every dependency names a valid entry of the other (or same) pool with the
  same address; a write held by WAR does not retire; the RAW, WAW youngest selects are one-hot.
* ``elb_txn_bank_pick``: every eligible entry has one level; ``sel1_q`` and ``sel2_q`` are
  disjoint; ``w1_q`` and ``w2_q`` are one-hot per bank and disjoint; a bank with selected entries
  has a ``W1``, with two or more a ``W2``.
* ``elb_txn_cand``: the per-entry load choice is one-hot per bank; the fast path loads at most one
  bank per pool and never a bank that has a valid entry.
* ``elb_txn_cand_bank``: the candidate's and the next candidate's bank holds the loaded entry (its
  one-hot bit); the two name distinct entries; a read and a write are never loaded at once.
* ``elb_txn_sched`` also: a shown next candidate is a valid, eligible entry of its bank, never
  one retired in the cycle before.
* ``elb_txn_fwd``: valid held until ready with stable payload; the presented read is in forwarding
  mode and its write is valid and not retiring.
* ``elb_txn_age_mon``: the stage-A select is one-hot; a flag is only set on a valid entry.
* ``elb_txn_drain``: each bank shows at most one pool; never a run and the hold at once; the run
  counters are 0 outside a run.
* ``elb_txn_rmw``: at most ``ELB_RMW_MAX`` writes in *wait*, and the wait count equals the
  waiting entries; a merge-done event matches at most one write; a retry event matches exactly
  one waiting write, never the one whose merge is done in that cycle; the RMW request names a
  valid, partial, not yet read write; scrub and write-back requests held with a stable payload until
  ready; one internal read per insertion; a stale write-back mark only with its insertion stage.
  ``elb_txn_sched`` also asserts that no write in *need* or *wait* is shown as a candidate or
  granted.

Registers of the internal requests
----------------------------------

``RMW_CTRL.WB_EN`` (write-back enable), ``RMW_CTRL.WB_QUOTA`` (write slots of the write-back
requester, in ``elb_dbuf``), ``RMW_STATUS`` (entries in *wait*, write-back pending), ``RMW_CNT``
(merges completed), ``RMW_UE_CNT`` (of them poisoned), ``WB_CNT`` (write-backs inserted and not
dropped), ``WB_DROP_CNT`` (write-backs dropped: at the insertion stage here, or in ``elb_ecc_wb``).
Counters are 32 bits, saturating, cleared by ``CNT_CTRL.CLEAR``.
