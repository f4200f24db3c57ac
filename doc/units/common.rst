Common cells
============

The common cells are the only place where the design touches a clock or reset crossing, a RAM,
a clock gate or a synchronizer. Every unit uses them through the module names and ports below.
All cells are in ``rtl/common/`` (file list ``rtl/common/common.f``); none imports ``elb_pkg``.
Every reset is active low and asynchronous. ``T``, ``REQ_T`` and ``RSP_T`` are type parameters
(default ``logic [7:0]``). Each cell checks its parameters at elaboration (``$error`` in a
generate block) and ends with concurrent assertions inside ``ifndef SYNTHESIS``.

.. contents::
   :local:

Clock and reset crossing rules
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - What crosses
     - Cell
     - Rule
   * - Reset of a clock domain
     - ``elb_rst_sync``
     - One per domain: asynchronous assertion, release on the clock. ``test_mode_i`` bypasses
       it for scan. A reset that one domain has alone never clears a flop of another domain:
       it crosses as a level (``elb_sync_bit``) that the other domain acts on at its own
       edges, and stops its side of an ``elb_fifo_async`` (``wr_stop_i`` / ``rd_stop_i``).
   * - A single level (enable, status flag, quasi-static bit)
     - ``elb_sync_bit``
     - The source is a flop; no logic between that flop and ``d_i``. Never synchronize two bits
       that must be seen together with two ``elb_sync_bit``.
   * - A single event (pulse)
     - ``elb_sync_pulse``
     - Pulses at least two destination clock periods apart (see the cell). Closer events need
       ``elb_fifo_async``.
   * - One request with a response (APB access)
     - ``elb_sync_reqack``
     - One transaction at a time; payloads cross only while held stable.
   * - A stream (AXI channel)
     - ``elb_fifo_async``
     - The only cell that moves multi-bit data at full rate between domains.

No other multi-bit signal crosses a domain. Inside the cells the crossing nets are the inputs of
``elb_sync_bit`` (its flops are ``sync_q``; stage 0 is the only flop that may go metastable) and
the storage of ``elb_fifo_async`` read from the other domain.

Timing constraints the SDC must give these cells (the cells do not carry them):

* clocks of different domains are asynchronous clock groups;
* the paths into ``elb_sync_bit`` stage 0 of an ``elb_fifo_async`` Gray pointer, and the paths
  from the ``elb_fifo_async`` storage to ``rd_data_o``, need a maximum delay of one period of
  the faster of the two clocks, so that the pointer bits arrive with less skew than one source
  clock and the storage has settled when the read side sees the pointer;
* the payload paths of ``elb_sync_reqack`` (``src_req_q`` to the destination, ``dst_rsp_q`` to
  the source) are stable for ``STAGES`` edges when sampled and need the same maximum delay.

elb_sync_bit
------------

Multi-flop synchronizer of one level into ``clk``.

:Parameters: ``STAGES`` (default 2, at least 2); ``RESET_VAL`` (default 0), the value every stage
   takes in reset.
:Ports: ``clk``, ``rst_n`` (destination clock and reset); ``d_i`` (asynchronous level);
   ``q_o`` (synchronized level).
:Latency: a change of ``d_i`` shows on ``q_o`` after ``STAGES`` to ``STAGES+1`` rising edges.
:Assertions: in simulation, once the chain has been refilled after reset, ``q_o`` equals ``d_i``
   delayed by ``STAGES`` cycles.

elb_rst_sync
------------

Reset synchronizer: asynchronous assertion, synchronous release.

:Parameters: ``STAGES`` (default 2, at least 2).
:Ports: ``clk``; ``arst_n_i`` (asynchronous reset request); ``test_mode_i`` (scan: 1 passes
   ``arst_n_i`` straight to the output); ``rst_n_o`` (reset for the domain).
:Latency: assertion is immediate (combinational); release on the ``STAGES``-th rising edge of
   ``clk`` after ``arst_n_i`` rises (one more if the release lands in the recovery window).
:Structure: the last stage is a separate flop (``rst_q``), the only driver of the reset net apart
   from the scan bypass multiplexer.
:Assertions: ``rst_n_o`` is low while ``arst_n_i`` is low; outside scan, a release of
   ``rst_n_o`` follows a clock edge at which ``arst_n_i`` was already high.

elb_sync_pulse
--------------

Toggle synchronizer for single-cycle events.

:Parameters: ``STAGES`` (default 2, at least 2).
:Ports: ``src_clk``, ``src_rst_n``, ``src_pulse_i`` (one event per high cycle); ``dst_clk``,
   ``dst_rst_n``, ``dst_pulse_o`` (one cycle per event).
:Latency: ``STAGES`` to ``STAGES+1`` destination edges from the source edge that sampled the pulse.
:Spacing: every toggle level must be sampled by two consecutive destination edges: source pulses
   must be more than one destination period plus the flop setup/hold window apart. The safe rule
   is two destination periods: one pulse per 10 source cycles at 500 MHz into 100 MHz, while at
   100 MHz into 400 MHz pulses may come in consecutive source cycles. Pulses closer than that are
   lost in pairs.
:Reset: ``src_rst_n`` and ``dst_rst_n`` must be one reset (asserted together, each released in
   its own domain); the owner resets the toggle with the destination and does not reset it with
   a reset of the source domain alone. A source-only reset while the toggle is 1, or a
   destination-only reset while the synchronized toggle is 1, would give one ``dst_pulse_o``
   without an event. ``src_pulse_i`` may fall at any time (a source-domain reset of its driver)
   but rises only at a source edge.
:Assertions: in the destination domain, a simulation counter of source events checks that no two
   events fall between two destination edges and that an event is followed by a quiet interval,
   and that every ``dst_pulse_o`` answers a source event counted since the destination's reset
   (no pulse from a one-sided reset).

elb_sync_reqack
---------------

One transaction at a time from ``src_clk`` to ``dst_clk`` with its response back, by a
four-phase request/acknowledge handshake. The APB bridge uses it: PREADY waits for
``src_rsp_valid_o``.

:Parameters: ``REQ_T``, ``RSP_T`` (payload types); ``STAGES`` (default 2, at least 2).
:Ports:

   .. list-table::
      :header-rows: 1
      :widths: 25 10 65

      * - Port
        - Dir
        - Meaning
      * - ``src_clk``, ``src_rst_n``
        - in
        - source clock and reset
      * - ``src_valid_i``, ``src_ready_o``, ``src_req_i``
        - in/out/in
        - request handshake (valid/ready; hold valid and payload until ready)
      * - ``src_rsp_valid_o``, ``src_rsp_o``
        - out
        - one-cycle pulse when the destination has answered; ``src_rsp_o`` holds until the next
          pulse
      * - ``dst_clk``, ``dst_rst_n``
        - in
        - destination clock and reset
      * - ``dst_valid_o``, ``dst_req_o``
        - out
        - one-cycle pulse per transaction; ``dst_req_o`` holds until the next pulse
      * - ``dst_rsp_valid_i``, ``dst_rsp_i``
        - in
        - the answer: once per transaction, in the ``dst_valid_o`` cycle or any later cycle

:Sequence: accept (request register written, request level 1) -> destination sees the level,
   captures the request, pulses ``dst_valid_o`` -> answer (response register written,
   acknowledge level 1) -> source sees it, captures the response, pulses ``src_rsp_valid_o`` and
   drops the request level -> destination drops the acknowledge -> source sees it and is ready
   again.
:Latency: request to ``dst_valid_o``: ``STAGES+1`` to ``STAGES+2`` destination edges; answer to
   ``src_rsp_valid_o``: ``STAGES+1`` to ``STAGES+2`` source edges; return to zero: about
   ``STAGES+1`` more edges in each domain before ``src_ready_o``.
:Reset: both sides are reset together; a one-sided reset during a transaction loses or repeats it.
:Assertions: source valid held and payload stable until ready; ``src_rsp_valid_o`` and
   ``dst_valid_o`` are single-cycle; ``dst_rsp_valid_i`` only while a request is in service; both
   crossing payloads stable while their level is high.

elb_fifo_async
--------------

Asynchronous FIFO with Gray-coded pointers, flop storage and first-word fall-through reads. It
carries the five AXI channels of each port between ``aclk`` and ``core_clk``.

:Parameters: ``T``; ``DEPTH`` (default 8, a power of 2, at least 4); ``SYNC_STAGES`` (default 2,
   at least 2); ``PARITY_W`` (default 0: no parity); ``WR_STOP_ASYNC`` (default 0: ``wr_stop_i``
   changes only at ``wr_clk`` edges; 1: it may rise at any time, see Stops).
:Ports: ``rst_n``, ``test_mode_i``; ``wr_clk``, ``wr_stop_i``, ``wr_valid_i``, ``wr_ready_o``,
   ``wr_data_i``, ``wr_empty_o``; ``rd_clk``, ``rd_stop_i``, ``rd_valid_o``, ``rd_ready_i``,
   ``rd_data_o``, ``rd_empty_o``, ``rd_arrived_o``, ``rd_perr_o``, ``wr_par_inv_i``,
   ``rd_par_inv_i``. With ``PARITY_W``
   above 0 each entry stores even parity over interleaved bit groups, computed in ``wr_clk``;
   ``rd_perr_o`` is high while ``rd_valid_o`` shows an entry whose parity is wrong (the owner
   counts and marks it at the transfer). Error injection (safety monitor), each in its own
   domain: ``wr_par_inv_i`` with a write stores that entry's parity with bit 0 inverted;
   ``rd_par_inv_i`` inverts bit 0 of the check of the shown entry, so ``rd_perr_o`` is high
   while it is shown (the owner holds ``rd_par_inv_i`` until the entry's transfer). Both are
   ignored with ``PARITY_W`` = 0. Both sides are valid/ready;
   ``rd_data_o`` shows the oldest entry while ``rd_valid_o`` is high (no read request needed).
   ``wr_ready_o`` and ``rd_valid_o`` come from flops, a pointer compare and the side's stop.
   ``wr_empty_o`` (``wr_clk``): every written entry has been read, as the write side sees it;
   ``rd_empty_o`` (``rd_clk``): no entry visible to the read side. ``test_mode_i`` (scan,
   static in functional operation): 1 passes ``rst_n`` straight through both reset
   synchronizers.
:Latency: an entry written at a ``wr_clk`` edge shows on ``rd_valid_o`` after ``SYNC_STAGES``
   ``rd_clk`` edges (one more when the pointer change lands in a flop's setup/hold window), and
   can be taken at the next edge: at most three read-side cycles from the write to the read
   handshake with ``SYNC_STAGES`` = 2. With ``WR_STOP_ASYNC`` = 1 the write pointer crosses one
   ``wr_clk`` edge after the write, so the count starts one write edge later. A read frees its
   entry for the writer after ``SYNC_STAGES`` to ``SYNC_STAGES+1`` write-side edges.
:Throughput: one entry per cycle of the slower clock, provided ``DEPTH`` covers the pointer round
   trip (about ``2 * SYNC_STAGES + 3`` cycles; ``DEPTH`` = 8 at ``SYNC_STAGES`` = 2).
:Reset: ``rst_n`` resets both sides together: it asserts asynchronously in both domains at once
   (entries in the FIFO are discarded) and is released through an ``elb_rst_sync`` in each
   domain. While a side is in reset, ``wr_ready_o`` (until one edge after the write side's
   release) and ``rd_valid_o`` are low; every transfer accepted after both releases is delivered
   once, complete and in order, whatever the order of the two releases. The cell has no
   one-sided reset: a reset of one domain alone is a stop of that side.
:Stops: a stop never clears a pointer and never reaches the other domain, so one side stops
   while the other runs on its own clock. ``wr_stop_i`` (``wr_clk``) holds ``wr_ready_o`` low.
   ``rd_stop_i`` (``rd_clk``) holds ``rd_valid_o`` low and takes every entry the read side sees,
   one per edge (discarded). A stop falls only at an edge of its own clock, at least two edges
   after it rose. ``rd_stop_i`` may rise at any time (a reset of the read domain, with
   ``rd_ready_i`` falling in the same instant): the Gray read pointer changes in at most one bit
   at that edge and stays whole, and while stopped the binary read pointer is recomputed from
   it. With ``WR_STOP_ASYNC`` = 1 ``wr_stop_i`` may also rise at any time (a reset of the write
   domain, whose valid and data may change in the same instant, so the write at that edge may
   leave a torn entry): the crossing write pointer follows the write one edge later and holds
   while stopped, its input and value differing in at most one bit, so that edge leaves it at
   its old or new value and the entry written at that edge is never shown; while stopped the
   write side returns to the shown pointer (unshown entries are withdrawn). The owner empties a
   stopped FIFO by holding the stops until ``wr_empty_o`` / ``rd_empty_o`` say so.
:Assertions: occupancy seen by each side at most ``DEPTH``; each Gray pointer changes in at most
   one bit per edge; the shown write pointer is the next entry to write or one behind it (none
   behind after a stopped write edge); no write accepted and no entry shown while stopped; no
   read of an entry not shown; write valid held and data stable until ready and read valid held
   and data stable until ready, outside a stop.

elb_fifo_sync
-------------

Synchronous FIFO of any depth, flop storage, with flush and fill level.

:Parameters: ``T``; ``DEPTH`` (default 4, at least 1, need not be a power of 2);
   ``FALL_THROUGH`` (default 0).
:Ports: ``clk``, ``rst_n``, ``flush_i``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``,
   ``out_valid_o``, ``out_ready_i``, ``out_data_o``, ``count_o`` (``$clog2(DEPTH+1)`` bits, the
   number of stored entries).
:Latency: ``FALL_THROUGH`` = 0: an entry shows on the output the cycle after it is written.
   ``FALL_THROUGH`` = 1: when the FIFO is empty the input passes combinationally to the output;
   a word taken in that cycle is never stored.
:Handshakes: ``in_ready_o`` is ``count_o < DEPTH``, from flops only; a full FIFO does not accept
   a write in the cycle it is read.
:Flush: ``flush_i`` empties the FIFO at the next edge; stored entries and a word accepted in the
   flush cycle are discarded (with ``FALL_THROUGH`` = 1 a word passing through an empty FIFO is
   still delivered if ``out_ready_i`` is high in that cycle).
:Assertions: count at most ``DEPTH``; no write when full; no read when empty; input valid held
   and data stable until ready, output likewise (both outside a flush).

elb_skid_buf
------------

Two-entry skid buffer: registered ``in_ready_o``, ``out_valid_o`` and ``out_data_o`` at one word
per cycle.

:Parameters: ``T``.
:Ports: ``clk``, ``rst_n``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``,
   ``out_ready_i``, ``out_data_o``.
:Latency: one cycle; no combinational path from ``out_ready_i`` to ``in_ready_o`` nor from the
   input to the output.
:Assertions: the skid register is never overwritten and is full only with the output register
   full; input and output valid held and data stable until ready.

elb_arb_rr
----------

Round-robin arbiter.

:Parameters: ``N`` (default 4, at least 1).
:Ports: ``clk``, ``rst_n``; ``req_i`` (``N`` bits); ``advance_i`` (the grant was accepted this
   cycle); ``gnt_o`` (``N`` bits, one-hot or zero); ``gnt_idx_o`` (``$clog2(N)`` bits, at least 1;
   0 when no grant).
:Behaviour: the first requester at or after the pointer wins, wrapping around. ``advance_i``
   moves the pointer just past the granted requester, so a requester that keeps requesting is
   granted within ``N`` accepted grants. Without ``advance_i`` the grant follows ``req_i``.
:Latency: ``gnt_o`` and ``gnt_idx_o`` are combinational from ``req_i`` and the pointer register.
   Each find-first-set is a ``log2(N)``-level prefix OR.
:Assertions: grant one-hot, a subset of the requests, nonzero whenever a request is;
   ``advance_i`` only with a grant.

elb_arb_wrr
-----------

Weighted round-robin arbiter.

:Parameters: ``N`` (default 4); ``WEIGHT_W`` (default 4).
:Ports: as ``elb_arb_rr``, plus ``weight_i`` (packed ``[N-1:0][WEIGHT_W-1:0]``: grants per turn;
   0 counts as 1).
:Behaviour: the first requester at or after the pointer wins. The winner keeps the pointer for up
   to its weight in consecutive accepted grants while it keeps requesting; after its last grant
   of the turn the pointer moves past it. When another requester is granted (the holder stopped
   requesting), that requester starts its own turn. Work-conserving: any request gets a grant.
   Under full load requester ``i`` gets ``weight_i[i] / sum(weight_i)`` of the grants, in turns
   of ``weight_i[i]`` consecutive grants. ``weight_i`` is read when a grant is accepted.
:Assertions: grant one-hot, a subset of the requests, nonzero whenever a request is; turn holder
   one-hot or zero; ``advance_i`` only with a grant.

elb_age_matrix
--------------

Allocation-order tracker with oldest-entry queries, used for oldest-first selection in the
transaction scheduler.

:Parameters: ``N`` (default 8, at least 2); ``NQ`` (default 1, number of queries).
:Ports:

   .. list-table::
      :header-rows: 1
      :widths: 25 10 65

      * - Port
        - Dir
        - Meaning
      * - ``clk``, ``rst_n``
        - in
        - clock and reset (all entries invalid)
      * - ``alloc_i``, ``alloc_idx_i``
        - in
        - one allocation per cycle (``$clog2(N)`` index bits): the entry becomes valid and
          younger than every other entry
      * - ``free_i``
        - in
        - ``N`` bits: entries leaving, any number per cycle
      * - ``valid_o``
        - out
        - ``N`` bits: valid entries
      * - ``query_i``
        - in
        - packed ``[NQ-1:0][N-1:0]`` masks
      * - ``oldest_o``
        - out
        - packed ``[NQ-1:0][N-1:0]``: per mask, the oldest valid entry in it, one-hot, or zero
          when no valid entry is in the mask
      * - ``older_o``
        - out
        - packed ``[N-1:0][N-1:0]``: ``older_o[i][j]`` = 1 when ``i`` and ``j`` are valid and
          ``i`` was allocated before ``j``

:Storage: ``N*(N-1)/2`` flops, one per pair. An allocation writes every pair that contains the
   new entry; nothing else changes the order, so the valid entries always form a strict total
   order and ``oldest_o`` is one-hot by construction.
:Same-cycle rules: an entry freed and allocated in the same cycle is a new allocation (valid,
   youngest). Frees and the allocation of one cycle show in the outputs from the next cycle.
:Latency: outputs combinational from the registers and ``query_i``; each oldest bit is one
   ``N``-input AND-OR (``log2(N)`` levels), no search loop.
:Assertions: allocation only of an entry that is invalid or freed in the same cycle; index in
   range; frees only of valid entries; each ``oldest_o[q]`` one-hot or zero and nonzero whenever
   the mask holds a valid entry.

elb_parity
----------

Even parity over interleaved bit groups, combinational: ``parity_o[g]`` is the XOR of the bits
``d_i[b]`` with ``b mod PW = g``. Any odd number of flipped bits in a group and any burst of up to
``PW`` adjacent flipped bits change it. Used by the RAM wrappers, ``elb_fifo_async`` and the replay
buffer of the safety monitor.

:Parameters: ``W`` (data bits), ``PW`` (parity bits, 1 to ``W``).
:Ports: ``d_i[W]``; ``parity_o[PW]``.

RAM wrappers: elb_ram_1rw and elb_ram_1r1w
------------------------------------------

Synchronous RAMs with parity, the only way the design instantiates a RAM.

:Parameters: ``DEPTH`` (at least 2); ``WIDTH``; ``PARITY_W`` (default 1, parity bits per word,
   0 = none, at most ``WIDTH``).
:Ports ``elb_ram_1rw``: ``clk``; ``en_i``, ``we_i``, ``addr_i`` (``$clog2(DEPTH)`` bits),
   ``wdata_i``; ``rdata_o``, ``perr_o``. ``en_i & we_i`` writes, ``en_i & !we_i`` reads.
:Ports ``elb_ram_1r1w``: ``clk``; ``we_i``, ``waddr_i``, ``wdata_i``, ``par_inv_i``; ``re_i``,
   ``raddr_i``, ``rdata_o``, ``perr_o``. ``par_inv_i`` stores the parity of this write with its
   bit 0 inverted (error injection of the safety monitor), so the next read of the word reports
   ``perr_o``.
:Latency: ``rdata_o`` and ``perr_o`` are valid in the cycle after the read and only then; users
   qualify ``perr_o`` with their own read-valid.
:Read during write (1R1W): a read and a write of the same address in one cycle return the old
   word.
:Parity: even parity over interleaved groups (``elb_parity``): data bit ``b`` belongs to group
   ``b mod PARITY_W``. The parity is computed on write and stored beside the word; on read every group is checked and
   ``perr_o`` is set if any group is wrong. Any odd number of flipped bits in a group is
   detected, and so is any burst of up to ``PARITY_W`` adjacent flipped bits.
:Reset: none; the contents are undefined until written.
:Assertions: addresses in range on every access.

Implementation:

* ``DEPTH * (WIDTH + PARITY_W)`` at most 4096 bits: a flop array, in synthesis and simulation.
* Above 4096 bits, with ``SYNTHESIS`` defined: ASAP7 macros tiled by ``elb_ram_macro_1rw``
  (fakeram7, one port, no write mask) or ``elb_ram_macro_1r1w`` (fakeregfile, one read and one
  write port, write mask tied to all ones). In simulation the same tiling runs on the behavioural
  macro models in ``syn/asap7_macros/`` when ``ELB_MACRO_MODELS`` is defined (add
  ``syn/asap7_macros/models.f`` to the file list), otherwise on a flop array.
* The tiling module picks the macro size with the least total footprint, counting the LEF outline
  plus the 2 um placement halo on each side, ties to fewer macros. Width is tiled by padding the
  last macro with zeros; depth by decoding the upper address bits into per-tile enables, with the
  read tile index registered to select the output in the next cycle.
* The fakeregfile abstracts define no read-during-write rule; the wrapper relies on the old-word
  behaviour described by the macro's own behavioural model, and the simulation model implements
  that.

Candidate macros (words x bits, LEF outline):

.. list-table::
   :header-rows: 1

   * - Macro
     - Ports
     - Outline (um)
   * - fakeregfile_32x46
     - 1R1W
     - 6.08 x 16.80
   * - fakeregfile_64x64
     - 1R1W
     - 8.36 x 28.00
   * - fakeregfile_128x64
     - 1R1W
     - 8.36 x 33.60
   * - fakeram7_64x21, _64x25, _64x28, _64x256
     - 1RW
     - 5.51 x 11.20, 13.11 x 6.00, 14.63 x 6.00, 33.25 x 46.80
   * - fakeram7_128x64
     - 1RW
     - 16.72 x 21.60
   * - fakeram7_256x32, _256x34, _256x256
     - 1RW
     - 8.36 x 42.00, 8.93 x 42.00, 33.25 x 84.00
   * - fakeram7_2048x39
     - 1RW
     - 20.33 x 166.60

Mapping of the arrays above 4096 bits (vision_main, with the widths and ``PARITY_W`` = 8 that
the data buffers use; dashcam_lite has none):

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits (data + parity)
     - Macros per instance
     - Instances
   * - Write data SRAM (512 data + 64 strobe + 1 poison)
     - 32 x 585 (577 + 8)
     - 13 x fakeregfile_32x46 (598 bits, 13 padding)
     - 1
   * - Read return buffer (512 data + 1 error)
     - 32 x 521 (513 + 8)
     - 12 x fakeregfile_32x46 (552 bits, 31 padding)
     - 6

That is 85 fakeregfile_32x46 macros in vision_main. The Liberty and LEF files of the macros used
must be in the flow's ``ADDITIONAL_LIBS`` and ``ADDITIONAL_LEFS``; the elaboration check reads the
same Liberty files as black boxes.

elb_clk_gate
------------

Integrated clock gate.

:Ports: ``clk_i``; ``en_i`` (functional enable); ``test_en_i`` (scan: forces the gate open);
   ``clk_o``.
:Behaviour: ``clk_o = clk_i & latched(en_i | test_en_i)``, the latch transparent while ``clk_i``
   is low, so the enable only changes ``clk_o`` between pulses. The enables are launched from
   rising-edge flops of ``clk_i``.
:Implementation: with ``SYNTHESIS`` defined, the ASAP7 cell ``ICGx1_ASAP7_75t_R`` (``CLK``,
   ``ENA`` = ``en_i``, ``SE`` = ``test_en_i``, ``GCLK``), so synthesis sees no latch; in
   simulation a behavioural latch and AND.
:Assertions: at each rising edge the latched enable equals ``en_i | test_en_i``.

Verification
------------

Unit tests (module-based SystemVerilog, Verilator ``--binary --timing --assert``, time unit
1 ps given on the command line with ``--timescale 1ps/1ps``; every test takes ``+SEED=<n>``):

``dv/unit/fifo_async`` (``tb_fifo_async``)
   Random valid/ready traffic with bursty probabilities at write 500 / read 400 MHz, write
   100 / read 400 MHz and 400 / 401 MHz; in each, four rounds of resets in traffic (both sides,
   write side only, read side only). An independent queue model, emptied when either reset
   asserts, checks ``rd_data_o`` against its head on every read-side cycle with ``rd_valid_o``
   high (order, loss, duplication, stale data), and a drain after each phase checks that nothing
   is left over. A directed probe checks the write-to-read-handshake latency (limit
   ``SYNC_STAGES + 1`` read-side edges) and the throughput with neither side stalling (at least
   0.95 entries per cycle of the slower clock). A watchdog stops a run whose written entries do
   not become readable. Prints ``fifo_async: PASS <n> transfers``; any error ends in ``$fatal``.

``dv/unit/age_matrix`` (``tb_age_matrix``, ``tb_age_matrix_env``)
   Two instances (``N`` = 8, ``NQ`` = 1 and ``N`` = 13, ``NQ`` = 3), each with a model keeping
   the valid entries in allocation order. Every cycle: random frees, a random allocation (often
   of an entry freed in the same cycle), random query masks; ``valid_o``, every ``oldest_o`` and
   every ``older_o`` bit are compared with the model. A reset in traffic empties the model. The
   test fails if allocation of a freed entry, a full matrix or a multiple free was never reached.

``dv/unit/arb_wrr`` (``tb_arb_wrr``)
   ``elb_arb_wrr`` (``N`` = 6) against a reference model written from the behaviour above, and
   ``elb_arb_rr`` against the same model with unit weights. Under full load the grant counts over
   50 whole rounds must equal the weights exactly (directed, all-zero and random weights); under
   random load, acceptance and weight changes the grant is compared every cycle, with a reset in
   traffic.

Run, from the repository root, for example::

   verilator --binary --timing --assert -Wall --timescale 1ps/1ps --top-module tb_fifo_async \
     lint/verilator.vlt -f dv/unit/fifo_async/files.f -Mdir <build dir> -o tb
   <build dir>/tb +SEED=1

The other cells have no unit test of their own; they are exercised through the units that use
them.
