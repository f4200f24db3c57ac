Address mapper and port arbiter (``rtl/arb``)
=============================================

This unit holds four modules:

* ``elb_addr_map``: translation of a system byte address into the DRAM granule address (rank,
  bank group, bank, row, granule column) with XOR bank hashing and the capacity check. It is
  instantiated by each port front end as its last stage (one per port).
* ``elb_port_arb``: the port arbiter between the port front ends and the transaction pools: one
  read and one write granule per core cycle, the minimum-bandwidth regulators above the QoS
  classes, weighted round-robin within a class and the read entries reserved for high-priority
  reads. Each direction is an ``elb_port_arb_dir``.
* ``elb_arb_min_bw``: one minimum-bandwidth regulator (token bucket) of one port and direction;
  ``elb_port_arb`` holds ``2 * NP`` of them and the counters of regulated granules.
* ``elb_intf_mon``: the interference monitor: a shadow open-row table per port and bank, the
  standalone and shared row-hit counts per port and window, and the boost into the arbiter.

.. contents::
   :local:

Address mapper: ``elb_addr_map``
--------------------------------

Parameters
~~~~~~~~~~

=================  ===============================================================================
parameter          meaning
=================  ===============================================================================
``CFG``            ``elb_pkg::elb_cfg_t`` configuration
``dram_addr_t``    ``elb_dram_addr_t`` of ``ELB_TYPEDEFS(CFG)``: fields ``rank``, ``bg``, ``ba``,
                   ``row``, ``col`` (granule column = DRAM column bits [9:3])
``payload_t``      any packed type; passed through unchanged (the port front end's granule
                   request)
=================  ===============================================================================

Elaboration checks: ``elb_cfg_ok(CFG)``; ``$bits(dram_addr_t)`` equals the sum of the rank, bank
group, bank, row and granule-column widths; at most two ranks, two bank-group and two bank bits
(the register layout); ``CFG.axi_addr_w`` at most 64.

Ports
~~~~~

=================  =====  =========================  ==============================================
port               dir    type                       meaning
=================  =====  =========================  ==============================================
``clk``            in     logic                      core clock
``rst_n``          in     logic                      core reset, active low, asynchronous
``csr_i``          in     ``elb_pkg::elb_csr_t``     registers; only ``csr_i.map`` is read
``in_valid_i``     in     logic                      a granule request is offered
``in_ready_o``     out    logic                      ``!out_valid_o | out_ready_i``
``in_addr_i``      in     ``[axi_addr_w-1:0]``       system byte address of the granule
``in_payload_i``   in     ``payload_t``              passed through
``out_valid_o``    out    logic                      registered
``out_ready_i``    in     logic                      downstream accepts
``out_addr_o``     out    ``dram_addr_t``            DRAM granule address
``out_decerr_o``   out    logic                      the address is at or above the capacity
``out_payload_o``  out    ``payload_t``              the payload of the transfer
=================  =====  =========================  ==============================================

Function
~~~~~~~~

Let ``A`` be ``in_addr_i`` zero-extended to 64 bits (bits at or above ``axi_addr_w`` read 0), and
``sel`` a 6-bit select field of ``csr.map``. Every DRAM address bit is one selected system bit:

======================  ========================================================================
DRAM bit                value
======================  ========================================================================
``row[i]``              ``A[row_sel[i]]`` for ``i < row_w``
``col[i]``              ``A[col_sel[i]]`` for ``i < gcol_w`` (granule column, 7 bits)
``rank``                ``A[rank_sel]`` with two ranks; 0 with one rank
``bg[i]``               ``A[bg_sel[i]] ^ (bg_xor_en[i] & row[bg_xor_row[i]])`` for ``i < bg_w``
``ba[i]``               ``A[ba_sel[i]] ^ (ba_xor_en[i] & row[ba_xor_row[i]])`` for ``i < ba_w``
``out_decerr_o``        ``A[63:20] >= capacity_mb``
======================  ========================================================================

``row[k]`` in the XOR terms is the mapped row bit (after its own select); a ``*_xor_row`` value at
or above ``row_w`` reads 0, so the XOR has no effect. The XOR makes the bank index depend on the
row, so that rows of a raster stream that map to the same bank without hashing spread over
several banks (permutation-based interleaving); it is a bijection on the address space for every
setting, because the row bits themselves are unchanged.

``capacity_mb = 0`` makes every address a decode error. The register reset values give the
recommended DDR4 map of ``vision_main`` (``doc/registers.rst``, "Address map defaults"): bank
group right above the granule, then column, bank, row and rank, with the bank-group bits hashed
with row bits 0 and 1 and the bank bits with row bits 3 and 4.

Software rules (not checked by the hardware): the selected bits of one configuration are
distinct, lie in ``[gran_off_w, axi_addr_w)`` (``gran_off_w`` = 6 in ``vision_main``, 5 in
``dashcam_lite``: the byte offset inside a granule is not mapped), and cover the
``log2(capacity)`` bits above the granule offset. With a non-bijective map two system addresses
share a DRAM granule; the controller stays functional (ordering works on DRAM addresses) but
data aliases. ``csr.map`` is changed only while the channel is quiesced: it is read in the cycle
of the input transfer, so a change with requests in flight maps them inconsistently.

Stage, latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One registered stage (the "split and address map: 1 cycle" of the latency budget is this stage;
the split itself happens in the cycle before, in the port). The register is a plain pipeline
register: ``in_ready_o = !out_valid_o | out_ready_i``, so a request streams through at one per
cycle while the arbiter accepts every cycle; with a stalled output the stage holds one request and
accepts nothing. The ready path is combinational from ``out_ready_i`` (the arbiter's grant) to
``in_ready_o``; the port front end registers or skids it upstream as its own timing needs.

Critical path: 64:1 select of the row bit (three 4:1 mux levels), a 32:1 select of the mapped row
bit for the XOR (chained after the row select), the XOR and the output flop: about 10 mux levels,
well within 2.5 ns. The capacity compare (44 bits against 16, upper bits constant) runs in
parallel.

Error cases
~~~~~~~~~~~

* Address at or above the capacity: ``out_decerr_o = 1`` with the transfer; ``out_addr_o`` is
  formed as for any address and must not be used. The port front end answers the request itself
  (SLVERR, no DRAM access) and never offers it to the arbiter.
* No other error is detected here (select values out of range read 0; see the software rules).

Assertions
~~~~~~~~~~

Output valid held until ready and ``out_addr_o``, ``out_decerr_o``, ``out_payload_o`` stable while
stalled; input valid held and ``in_addr_i`` stable while stalled (upstream rule); no input
accepted over a stalled output.

Port arbiter: ``elb_port_arb``
------------------------------

Parameters and ports
~~~~~~~~~~~~~~~~~~~~

Parameters ``CFG`` and ``req_t`` (``elb_req_t`` of ``ELB_TYPEDEFS(CFG)``). ``NP`` =
``CFG.num_ports``; ``ENTRY_W`` = ``elb_pkg::entry_w(CFG)``; ``CW`` = ``CFG.cnt_w``.

======================  =====  ===========================  ========================================
port                    dir    type                         meaning
======================  =====  ===========================  ========================================
``clk``, ``rst_n``      in     logic                        core clock and reset
``csr_i``               in     ``elb_pkg::elb_csr_t``       ``csr_i.port`` and ``csr_i.qos`` are read
``cnt_clr_i``           in     logic                        clear the regulated-granule counters
``rd_req_valid_i``      in     ``[NP-1:0]``                 read granule offered by port *p*
``rd_req_i``            in     ``req_t [NP-1:0]``           its request
``rd_req_ready_o``      out    ``[NP-1:0]``                 port *p*'s read is transferred
``wr_req_valid_i``      in     ``[NP-1:0]``                 write granule offered by port *p*
``wr_req_i``            in     ``req_t [NP-1:0]``           its request
``wr_req_ready_o``      out    ``[NP-1:0]``                 port *p*'s write is transferred
``wr_lock_i``           in     ``[NP-1:0]``                 port *p* is inside an exclusive write
                                                            burst: grant writes to *p* only
``boost_i``             in     ``[NP-1:0]``                 interference-monitor boost
``rd_free_i``           in     ``[ENTRY_W:0]``              free read-pool entries (registered)
``ins_rd_valid_o``      out    logic                        a read is offered to the read pool
``ins_rd_o``            out    ``req_t``                    the granted read, ``cls`` set
``ins_rd_ready_i``      in     logic                        the read pool accepts (not from valid)
``ins_wr_valid_o``      out    logic                        a write is offered to the write pool
``ins_wr_o``            out    ``req_t``                    the granted write, ``cls`` set
``ins_wr_ready_i``      in     logic                        the write pool accepts (not from valid)
``rd_reg_cnt_o``        out    ``[NP-1:0][CW-1:0]``         read granules granted under regulation
``wr_reg_cnt_o``        out    ``[NP-1:0][CW-1:0]``         write granules granted under regulation
======================  =====  ===========================  ========================================

Structure
~~~~~~~~~

Two identical, independent arbiters (``elb_port_arb_dir``): one for reads, one for writes. A write
can never hold off a read (and the reverse), because they share no state and no grant. Each
direction has ``NP`` minimum-bandwidth regulators (``elb_arb_min_bw``, below); a regulator tells
the arbiter by ``tok[p]`` that its port holds at least one token. Each arbiter is combinational
from its inputs, the token counters and the round-robin state registers:

1. **Class.** ``map_cls[p] = csr.port.qos_class[req.qos]`` (``elb_qos_cls_e``; the code 3 counts
   as HIGH). The effective class is ``eff_cls[p] = min(map_cls[p] + boost_i[p], HIGH)``: a boost
   raises a port's class by one.
2. **Eligibility.** For writes ``elig[p] = valid[p]``. For reads ``elig[p] = valid[p] &
   (map_cls[p] == HIGH | tok[p] | rd_free_i > csr.port.rd_hp_reserve)``: a read whose mapped
   class is NORMAL or LOW and whose port holds no token is granted only while more read entries
   are free than are reserved. The reserve in effect is ``min(csr.port.rd_hp_reserve,
   CFG.rd_pool - 1)``: a programmed value at or above the read-pool size would keep these reads
   out for good, so it acts as ``rd_pool - 1`` and they enter an empty pool. A regulated read (port holding a token) is granted like a
   high-class read into the reserved entries, so that the reservation holds end to end. The
   reserve check uses the class from the QoS map, not the boosted class, so that the
   interference boost never takes the entries kept for the ports that software made high
   priority. While some ``wr_lock_i[p]`` is high, only that port is eligible on the write side
   (``elig &= wr_lock_i``; see "Exclusive write lock").
3. **Priority level.** Four levels, highest first:

   ======  =================  ==================================================================
   level   name               requests in it
   ======  =================  ==================================================================
   3       ``LVL_REG``        eligible, port holds a token (``tok[p]``)
   2       ``LVL_HIGH``       eligible, ``eff_cls = HIGH``, not in level 3
   1       ``LVL_NORMAL``     eligible, ``eff_cls = NORMAL``, not in level 3
   0       ``LVL_LOW``        eligible, ``eff_cls = LOW``, not in level 3
   ======  =================  ==================================================================

   Each eligible port is in exactly one level.
4. **Round-robin within the level.** One ``elb_arb_wrr`` (``N = NP``, ``WEIGHT_W = 4``) per level
   and direction; each keeps its own pointer, so the rotation of one level is not disturbed by
   grants in another. The class levels use the weights ``csr.port.arb_weight[p]`` (0 counts as 1);
   the regulator level uses weight 1 for every port (plain round-robin: the token buckets set the
   shares there, see the bound below). The winning level is the highest level with a request; its
   arbiter's one-hot grant is the grant.
5. **Output.** ``ins_*_valid_o = |elig``; ``ins_*_o`` = the granted port's request (AND-OR
   select by the one-hot grant) with ``cls`` replaced by ``ELB_CLS_REG`` when the port is in
   level 3, else by ``eff_cls``; ``*_req_ready_o[p] = grant[p] & ins_*_ready_i``. The arbiter of
   the winning level advances on the transfer (``ins_*_valid_o & ins_*_ready_i``); the other
   levels' arbiters hold. A transfer of port *p* in level 3 takes one token of *p*'s regulator
   and counts in ``*_reg_cnt_o[p]``.

A regulated granule carries ``cls = ELB_CLS_REG`` into its pool; the transaction scheduler ranks
``cls >= HIGH`` as high priority, so a regulated read has the standing of a high-priority read in
the per-bank pick and in the command pick, and it was granted into the reserved read entries.

Minimum-bandwidth regulator: ``elb_arb_min_bw``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One token bucket per port and direction, in ``core_clk``. Registers (``csr.qos``, fields of
``QOS_REG_RD[p]`` / ``QOS_REG_WR[p]`` and ``QOS_REG_WINDOW``):

==================  ======  ====================================================================
field               bits    meaning
==================  ======  ====================================================================
``EN``              1       regulator of port *p* and this direction enabled
``RATE``  (``R``)   16      guaranteed granules per regulation window; 0 disables the regulator
``BURST`` (``B``)   8       bucket depth: tokens a port may save while it does not use them
                            (0 counts as 1)
``WINDOW`` (``W``)  16      regulation window in core cycles, shared by all regulators; 0
                            disables every regulator
==================  ======  ====================================================================

The regulator is **active** when ``EN = 1``, ``R != 0`` and ``W != 0``; an inactive regulator holds
no token and its accumulator at 0. Token generation without a divide: an accumulator
``acc`` (16 bits, ``0 <= acc < W``) adds ``R`` every cycle and gives one token each time it
reaches ``W``:

* ``step = W - R`` is registered from the register values (0 when ``R >= W``); so ``earn =
  (acc >= step)``, and ``acc`` becomes ``acc - step`` on an earn, else ``acc + R``. One compare
  and two 16-bit adders in parallel, then a 2:1 select.
* A change of ``R`` or ``W`` reaches ``step`` one cycle later; ``acc`` above a lowered ``W`` earns
  at once and falls back into range.
* In ``T`` cycles an active regulator earns at least ``floor(T * R / W)`` and at most
  ``ceil(T * R / W)`` tokens, at most one per cycle (``R >= W``: one every cycle).

Token counter ``tok`` (8 bits, ``0 <= tok <= max(B, 1)``): plus one on an earn, minus one on a
regulated transfer (``take``), both in one cycle leave it unchanged; an earn at the depth is lost.
A depth lowered below ``tok`` clamps ``tok`` at the next edge. ``tok != 0`` is the regulator's
output to the arbiter (a register, no logic behind it but an 8-input OR).

**Guarantee.** Let the port *p* and one direction be given, ``R_q`` the rate of port *q*'s
regulator of that direction (0 for an inactive one), ``B_p`` the depth of *p*'s. Load condition:

* every active regulator of the direction has ``R_q <= W / NP`` (so the sum of the rates is at
  most ``W``: at most one regulated granule per cycle, the arbiter's rate);
* *p* has a request of that direction waiting at the arbiter in every cycle of the interval;
* the pool accepts in every cycle of the interval (``ins_*_ready_i``; for reads a free read
  entry: regulated reads pass the reserve but not a full pool);
* no port holds ``wr_lock_i`` for longer than its exclusive burst (write side).

Then, in any interval of ``T`` such cycles, *p* is granted at least
``floor(T * R_p / W) - B_p - 1`` granules under regulation, and a token of *p* waits at most
``NP`` cycles for its grant. Reason: a port holding a token is in the top level, which is served
every cycle and rotates; at most ``NP - 1`` other ports are granted before *p*. Tokens of *p*
arrive at least ``W / R_p >= NP`` cycles apart, so between two arrivals *p* is served at least
once while it holds a token: the token count does not rise from one arrival to the next, and at
most the one arrival at the start of the interval meets a full bucket (one token lost). The
granted count is the tokens held at the start plus those earned, minus the one lost and the at
most ``B_p`` held at the end. Above ``W / NP`` for some port the bound is not guaranteed (the
round-robin among token holders does not give a port more than ``1 / NP`` while all of them hold
tokens). Not covered either: cycles in which the pool is full (tokens then accumulate to the depth
and the excess is lost), and a port that stops requesting (its unused tokens are capped at the
depth, so an idle port can come back with at most ``B_p`` granules ahead of its rate).

The regulated granule is ranked as high priority in the pools, so the guarantee at the arbiter
carries through the scheduler as far as high-priority reads do (per-bank pick first, command pick
above age), within the read reserve.

Counters: ``rd_reg_cnt_o[p]`` / ``wr_reg_cnt_o[p]`` count regulated transfers, ``CW`` bits,
saturating at all ones, cleared by ``cnt_clr_i`` (``CNT_CTRL.CLEAR``; a transfer in the clearing
cycle is lost). Read as ``QOS_REG_RD_CNT[p]`` / ``QOS_REG_WR_CNT[p]`` through ``sts.qos``.

Exclusive write lock
~~~~~~~~~~~~~~~~~~~~

An exclusive write burst of more than one granule is written atomically against other writes:
the port checks its reservation at the transfer of the burst's first granule, and from that
transfer until the transfer of its last granule it holds ``wr_lock_i[p]`` (a register of the
port). While a lock is high the write arbiter grants only that port, so no write of another
port enters the write pool between the granules of the burst, and every granule of the burst is
covered by the check of the first (``doc/units/port.rst``, "Exclusive access"). The port offers
the burst's granules in consecutive cycles (their data is complete before the first is offered),
so the lock lasts as many cycles as the burst has granules while the pool accepts: two in
``vision_main``, four in ``dashcam_lite``. A lock can start only with a transfer of that port, so
at most one port holds it (asserted). The read side has no lock.

Handshakes and hazards
~~~~~~~~~~~~~~~~~~~~~~

* Port side: ``*_req_valid_i`` is a valid/ready handshake; the port holds valid and payload until
  ``*_req_ready_o``. The ready is combinational from the valids, the classes, the token bits and
  ``ins_*_ready_i``.
* Pool side: a transfer happens in a cycle with ``ins_*_valid_o & ins_*_ready_i``. The offer is
  re-arbitrated every cycle, so while ``ins_*_ready_i`` is low the offered request may change (a
  higher class arrives, a token arrives) or ``ins_rd_valid_o`` may drop (``rd_free_i`` falls to
  the reserve and only normal or low reads without tokens wait). This is the one boundary of the
  block where valid is not held: the pools sample the offer only together with their own ready,
  which does not depend on valid, so no combinational loop and no lost request can result.
* ``rd_free_i`` is a register of the transaction scheduler that counts free read entries at the
  start of the cycle, including every insertion of earlier cycles. One read is inserted per cycle
  at most, so the reserve is never overrun by more than the comparison allows: a normal read is
  granted only with at least ``rd_hp_reserve + 1`` free entries and takes one, leaving
  ``rd_hp_reserve`` for high-priority and regulated reads.
* ``csr.port`` and ``csr.qos`` fields are read every cycle; a change of weights takes effect at
  the next accepted grant of a WRR (the common cell's rule). ``csr.port.port_en`` is applied in
  the port front end, not here.
* Starvation: classes are strict priorities, so a LOW port without a regulator can wait as long as
  higher classes keep requesting; inside the pools the promotion timer bounds the wait of a read
  once inserted. A regulator bounds it at the arbiter (the guarantee above).

Stage, latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No register on the request path: the grant and the selected request are combinational and the
pool registers the request at the transfer ("arbitration and pool insert: 1 cycle" of the latency
budget is the pool's insertion register). One read and one write per cycle, every cycle,
whatever the mix. State registers: the WRR pointers and turn counters (four per direction), the
regulators (accumulator, step, token counter) and the counters.

Port bound. The arbiter passes one read granule per core cycle (25.6 GB/s in ``vision_main``), but
one port cannot offer that many: a 256-bit AXI port at 500 MHz carries at most 32 B x 500 MHz =
16 GB/s, 62.5 % of the DQ peak, and its return buffer (32 granules) only lets it run ahead of its R
channel by that much. A single streaming port therefore uses at most 62.5 % of the DFI read-data
slots, below the requirement's 90 % for one port streaming sequential 256-byte reads; the
specification keeps that target and lists it as a known miss with this reason (architecture, "Port
bound"). In ``dashcam_lite`` the same ratio holds (64 bits at 500 MHz = 4 GB/s against 6.4 GB/s).
Two ports streaming are not limited by it (``make test CFG=<cfg> TEST=stream_rd SEED=1``; figures
in the README's measured results).

Critical path (``vision_main``, six ports): the port's registered ``qos`` -> 16:1 class select (two
bits) -> boost increment and level decode (with the registered token bits) -> WRR grant (prefix
OR over six requesters, two parallel find-first-set) -> level select -> one-hot AND-OR select of
the ~60-bit request -> the pool's insertion logic. The arbiter's part is about 12 gate levels; the
ready returns to the port through the same grant. The regulator's own path (compare and
subtract of 16 bits, token counter update) ends in its registers.

Error cases
~~~~~~~~~~~

Decode errors never reach the arbiter (handled in the port). A request of a disabled port cannot
arrive (the port stops accepting AXI requests). No error is detected here.

Assertions
~~~~~~~~~~

Read and write grants one-hot or zero and only to valid, eligible ports; a read of mapped class
NORMAL or LOW from a port without a token is never granted with ``rd_free_i`` at or below the
reserve in effect;
``*_req_ready_o`` only with the pool's ready; ``ins_*_valid_o`` whenever some port is eligible;
the transferred request is the granted port's request with its class (``ELB_CLS_REG`` exactly
when the port holds a token); a port holding a token is granted over every port without one;
lock one-hot or zero and a locked cycle grants only the locked port; port-side valid held and
payload stable until ready (upstream rule). Regulator: ``tok`` never above the depth, ``acc``
below ``W`` when active (after a cycle of a window change), ``take`` only with ``tok != 0``, no
token and ``acc = 0`` when inactive; each of these is also written as a clocked assertion of one
expression (for a later SymbiYosys proof).

Interference monitor: ``elb_intf_mon``
--------------------------------------

Function
~~~~~~~~

For each port *p* the monitor estimates the row-hit count *p* would have had running alone and
compares it with the row hits it got in the shared channel:

* **Shadow open-row table**: per port *p* and flat bank *b* an entry {valid, row}, the row that *p*
  would have open in *b* had it run alone (open-page assumption: a row stays open until the same
  port accesses another row of that bank; refresh and precharges of other ports do not close it).
  Every granule of *p* transferred by the arbiter (reads and writes) looks up its entry: a
  **standalone hit** when the entry is valid and holds the granule's row; then the entry takes the
  granule's row (valid). Updates follow arbitration order; a read and a write transferred in one
  cycle count as the read first: when both are of the same port and bank, the write compares
  with the read's row and the entry ends with the write's row.
* **Shared hit**: a column command issued for port *p* (``col_issue.valid``, ``col_issue.req.port``)
  together with the bank machines' ``row_hit_evt`` pulse of that cycle (the command found its row
  open without an ACT of its own; the pulse comes in the cycle of the ``col_issue`` it counts).
* Per window of ``csr.qos.intf_window`` core cycles (``QOS_INTF_WINDOW``), per port: ``alone[p]`` =
  standalone hits, ``shared[p]`` = shared hits (16 bits each, saturating). At the end of a window
  both are latched into the status (``QOS_INTF_CNT[p]``), the counting restarts from 0, and in
  the next cycle ``gap[p] = alone[p] - shared[p]`` (0 when negative) is latched
  (``QOS_INTF_GAP[p]``) and ``boost[p] = csr.qos.intf_en & (gap[p] > csr.qos.intf_thr)`` is set
  for the following window (``QOS_INTF_STATUS.BOOST``). The boost raises the port's class by one
  in both directions of the arbiter (``boost_i``).

Counts, not rates, are compared: both counts cover the same granules of the port (the ones
transferred in the window, counted at transfer and at column issue), so their difference is the
port's row-hit loss in granules per window, and the threshold is in the same unit (no divide).
Granules in flight at a window edge are counted at their transfer in one window and at their
column issue in the next; the error is at most the port's queued granules.

``QOS_INTF_WINDOW = 0`` stops the monitor: no counting, boost 0, status held. Internal requests
(read-modify-write, scrubbing, write-back) have no shadow lookup; a column command of theirs counts
for the port in ``col_issue.req.port`` (the port of the request that caused it).

Interrupt: ``csr.qos.intf_irq_en`` (``QOS_INTF_CTRL.IRQ_EN``) makes ``sts.qos.irq`` high while any
port is boosted (a level, cleared when the boosts end or the enable is cleared). The register
block ORs ``sts.qos.irq`` into ``irq`` beside the safety monitor's fault interrupt (``elb_regs``,
the fault-interrupt input of ``elb_regs_status``); it is not latched in ``IRQ_STATUS``.

Ports
~~~~~

====================  =====  ==============================  =======================================
port                  dir    type                            meaning
====================  =====  ==============================  =======================================
``clk``, ``rst_n``    in     logic                           core clock and reset
``csr_i``             in     ``elb_pkg::elb_csr_t``          ``csr_i.qos`` is read
``rd_valid_i``        in     logic                           read transfer of the arbiter
``rd_req_i``          in     ``req_t``                       its request (``port``, ``addr``)
``wr_valid_i``        in     logic                           write transfer of the arbiter
``wr_req_i``          in     ``req_t``                       its request
``col_valid_i``       in     logic                           ``col_issue.valid``
``col_port_i``        in     ``[PORT_W-1:0]``                ``col_issue.req.port``
``row_hit_i``         in     logic                           ``row_hit_evt`` of the bank machines
``boost_o``           out    ``[NP-1:0]``                    boost per port (registered)
``alone_o``           out    ``[NP-1:0][15:0]``              standalone hits, last window
``shared_o``          out    ``[NP-1:0][15:0]``              shared hits, last window
``gap_o``             out    ``[NP-1:0][15:0]``              their difference (0 when negative)
``irq_o``             out    logic                           interrupt level (registered)
====================  =====  ==============================  =======================================

Pipeline and storage
~~~~~~~~~~~~~~~~~~~~

1. Cycle ``t``: the arbiter transfers the granule (combinational). Its port, flat bank and row
   are registered (stage 1; one register set per direction; the shared-hit pulse is registered
   with its port in the same stage).
2. Cycle ``t + 1``: lookup. The entry of (port, bank) is selected from the table (an
   ``NP * NB``-to-1 select of ``row_w + 1`` bits per direction), compared with the row, and the
   entry is written with the new row. The hit is registered (stage 2). The lookup and the update
   of an entry are in the same cycle, so back-to-back granules of one port and bank see each
   other without a bypass; the only bypass is the same-cycle read-then-write pair above.
3. Cycle ``t + 2``: the per-port counters add the hits (0 to 2 standalone and 0 or 1 shared per
   port and cycle).

Storage: the table is ``NP * NB * (row_w + 1)`` flops, 6 x 32 x 17 = 3,264 bits in
``vision_main`` and 2 x 8 x 17 = 272 bits in ``dashcam_lite``, below the RAM wrapper's 4,096-bit
limit (the architecture keeps shadow row tables in flops). Two lookups per cycle (one per
direction) need two read selects; no search over banks. The table is reset to invalid entries
(control state: the valid bits are reset, the rows are datapath with enables). Critical path: the
registered index -> 192:1 select (eight 2:1 levels) -> 16-bit equality -> hit register, about 14
gate levels.

Assertions
~~~~~~~~~~

Boost only with ``intf_en``; gap never above ``alone``; counters saturate (never wrap); the
window counter stays below the window; a shared hit only with a column command.

Registers of the unit
---------------------

Offsets in the register map (``doc/registers.rst`` has the field tables):

=======================  ===========  ====  ===============================================
register                 offset       acc.  fields
=======================  ===========  ====  ===============================================
``QOS_REG_WINDOW``       0x440        RW    ``CYCLES`` 15:0 (reset 1024)
``QOS_INTF_CTRL``        0x444        RW    ``EN`` 0 (boost enable, reset 0), ``IRQ_EN`` 1
``QOS_INTF_WINDOW``      0x448        RW    ``CYCLES`` 15:0 (reset 4096; 0 stops the monitor)
``QOS_INTF_THRESHOLD``   0x44C        RW    ``VALUE`` 15:0 (granules per window, reset 64)
``QOS_REG_RD[p]``        0x460 + 4p   RW    ``RATE`` 15:0, ``BURST`` 23:16 (reset 4), ``EN`` 31
``QOS_REG_WR[p]``        0x480 + 4p   RW    same for writes
``QOS_REG_RD_CNT[p]``    0x4A0 + 4p   RO    read granules granted under regulation
``QOS_REG_WR_CNT[p]``    0x4C0 + 4p   RO    write granules granted under regulation
``QOS_INTF_STATUS``      0x700        RO    ``BOOST`` 7:0, bit per port
``QOS_INTF_CNT[p]``      0x720 + 4p   RO    ``ALONE`` 15:0, ``SHARED`` 31:16 (last window)
``QOS_INTF_GAP[p]``      0x740 + 4p   RO    ``GAP`` 15:0 (last window)
=======================  ===========  ====  ===============================================

``p`` runs over ``ELB_MAX_PORTS`` (8); registers of ports at or above ``NP`` have no effect;
``QOS_REG_RD`` and ``QOS_REG_WR`` of those ports are read/write with the table's reset values, the
others read 0. The regulator is programmed through ``QOS_REG_*`` only (``PORT_CFG[p]`` has no
regulator field).

What was run
------------

On this revision (both configurations unless noted):

* ``make utest UTEST=port_arb SEED=1`` and ``SEED=2``: the port arbiter with its regulators and
  the interference monitor against the unit testbench's models (token buckets, the guaranteed
  bound in 256-cycle blocks under saturation, the write lock, shadow rows and window counts),
  ``vision_main`` configuration only; both pass.
* ``make test`` of ``excl_access`` (exclusive bursts of two granules to 128 bytes: EXOKAY, and
  OKAY after a write to one of their granules), ``single_port_random`` and ``all_ports_random``
  (exclusive pairs of two granules among random traffic), ``apb_regs`` (the QoS registers and the
  reset map), ``cam_mix``, ``display_latency``, ``stream_rd`` and ``idle_read_latency`` with the
  regulators and the boost off (their reset state): all pass but ``stream_rd``, whose one-port
  figure is a listed known failure (``dv/tests/known_fail.txt``); figures in the README's
  measured results.
* ``make utest UTEST=port_split`` (exclusive bursts over several granules): passes.

* ``make formal`` (``dv/formal/arb_min_bw/``): the regulator's five assertions
  (token count within the depth, one step per cycle, no take without a token, inactive state
  clear, accumulator below the window) proved by k-induction with every register field free;
  the proof fails, as it must, with the depth clamp removed (a check by hand).

The grant-select assertions of ``elb_port_arb_dir`` are written in the same one-expression form
(the ports' hold rules are assumptions under ``FORMAL``), but a proof of that module was not
run: Yosys' SystemVerilog frontend rejects the ``$onehot0`` and implication assertions of the
common cell ``elb_arb_wrr`` that it instantiates.

Top-level tests with the regulators and the boost enabled (written from this specification,
``doc/testplan.rst``): ``make test CFG=vision_main TEST=min_bw SEED=1`` passes (the guarantee
over every load-condition run, ``QOS_REG_RD_CNT`` equal to the transfer log's count; the
bandwidth of port 0 at LOW with and without its reservation: README, measured results);
``make test CFG=dashcam_lite TEST=min_bw SEED=1`` fails on the test's own load-condition
share (59 % of the window, the 8-entry read pool is often full; the guarantee held over every
run). ``make test TEST=interference SEED=1`` (both configurations) passes: ``ALONE`` and
``SHARED`` sums equal the testbench's shadow-row and column-issue counts, ``GAP`` and ``BOOST``
follow their definition in every window; the raster port's row-hit rate was 92.3 % without and
92.6 % with the boost in ``vision_main`` (90.5 % and 90.2 % in ``dashcam_lite``).
``make test TEST=excl_access SEED=1`` (both) passes with exclusives of 2 and 4 granules against
competing writes to each granule.

Synthesis and layout of the port arbiter: README ("Synthesis and layout"; ``port_arb`` in the
layout table).

Known limitations
-----------------

* The regulator guarantee is stated only for rates up to ``WINDOW / NP`` (see "Guarantee").
