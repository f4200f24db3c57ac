Port front end (``rtl/port``)
=============================

``elb_port`` is the AXI4 slave of one port. It takes AXI bursts in the port's own ``aclk``
domain, moves them into ``core_clk`` through asynchronous FIFOs, splits them into granule
requests (one BL8 column access: 64 B in ``vision_main``, 32 B in ``dashcam_lite``), maps each
granule to its DRAM address, reserves the data space of every granule (a write-data slot or a
return-buffer entry) and offers the granules to the port arbiter. On the way back it rebuilds the
AXI R beats from returned granules and posts B responses. It runs the port's exclusive-access
monitor, checks every granule against the address firewall's regions and answers decode errors
and denied accesses itself. The top instantiates one ``elb_port`` per port.

.. contents::
   :local:

Parameters and derived sizes
----------------------------

Parameters, as the top passes them: ``CFG`` (``elb_pkg::elb_cfg_t``), ``PORT_IDX`` (this port's
index, written into ``req.port``), and the struct types ``req_t`` (``elb_req_t``), ``wd_t``
(``elb_wd_t``), ``rob_out_t`` (``elb_rob_out_t``) and ``dram_addr_t`` (``elb_dram_addr_t``).

=====================================  ==================  ==================  ==================
quantity                               symbol              ``vision_main``     ``dashcam_lite``
=====================================  ==================  ==================  ==================
AXI data / strobe width                ``DW`` / ``SW``     256 / 32            64 / 8
AXI address / ID width                 ``AW`` / ``IW``     34 / 8              32 / 2
granule bytes, offset bits             ``GB``, ``GOW``     64, 6               32, 5
bus words per granule                  ``BPG``             2                   4
beats of one granule, at most          ``GB`` (size 0)     64                  32
write-data slot index bits             ``wslot_w``         5                   3
return-buffer entries, index bits      ``rob_depth``       32, 5               8, 3
exclusive reservations                 ``excl_entries``    4                   2
AXI channel FIFO depth                 ``axi_fifo_depth``  8                   8
firewall regions                       ``NR``              16                  8
=====================================  ==================  ==================  ==================

Elaboration checks: ``elb_pkg::elb_cfg_ok(CFG)``; ``BPG`` at least 2 (the bus is narrower than a
granule); ``PORT_IDX < CFG.num_ports``; ``axi_fifo_depth`` at least 8 (full rate through the
asynchronous FIFOs); ``CFG.fw_regions`` from 1 to 16 (``elb_pkg::elb_cfg_ok``); the widths of
``req_t``, ``wd_t``, ``rob_out_t`` and ``dram_addr_t`` against the configuration.

Interfaces
----------

AXI4 slave (``aclk`` domain)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All five channels of one port: ``s_axi_aw*``, ``s_axi_w*``, ``s_axi_b*``, ``s_axi_ar*``,
``s_axi_r*`` (the top's signal list without the port index), with ``aclk`` and the active-low
asynchronous ``aresetn``.

* Supported: INCR, WRAP and FIXED bursts, lengths 1 to 256, every size up to the bus width,
  unaligned start addresses, byte strobes, IDs of ``CFG.axi_id_w`` bits, AxQOS (passed to the
  arbiter as ``req.qos``), AxLOCK (exclusive access).
* AxPROT is carried with the burst into ``core_clk`` and by each of its granules, for the
  firewall (section "Firewall"; AxPROT[1] is the secure bit). AxCACHE is accepted and not used.
* ``s_axi_awready`` / ``s_axi_arready`` are low while ``csr.port.port_en[PORT_IDX]`` is 0 or
  ``accept_hold_i`` is 1 (both synchronized into ``aclk``; requests already accepted complete,
  with their W beats; the AW and AR handshakes are the burst boundaries), while the channel FIFO is
  full, and while the port is in reset or its flush (see Reset). ``s_axi_wready`` is low while
  the W FIFO is full or stopped. Ready never depends on the master's valid.
* Master rules the port relies on (AXI): a burst does not cross a 4 KB boundary (an INCR burst
  that does wraps inside its 4 KB page); WRAP bursts start aligned to their size; WSTRB is set only
  on byte lanes that carry data for the beat's address and size (strobes are used as given,
  not masked); WLAST on the last beat of every burst (used only to pack W beats, the beat count
  comes from AWLEN); AxSIZE not above the bus width (a larger size is treated as the bus width).
* R beats of different IDs may interleave at granule boundaries (AXI4 permits read data
  interleaving); beats of one ID never interleave and leave in request order. B responses leave
  in AW order.

Core side (``core_clk`` domain)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================  =====  ==================  ================================================
signal                   dir    type                meaning
=======================  =====  ==================  ================================================
``clk``, ``rst_n``       in     logic               core clock, core reset (already synchronized)
``test_mode_i``          in     logic               scan: the reset synchronizers pass their
                                                    reset inputs
``csr_i``                in     ``elb_csr_t``       ``map``, ``port.port_en``, ``port.excl_en``
``fw_i``                 in     ``elb_fw_cfg_t``    firewall region table (register block's
                                                    ``fw_o``)
``rd_req_valid_o``       out    logic               read granule offered to the arbiter
``rd_req_o``             out    ``req_t``           ``port``, ``id``, ``qos``, ``cls`` = LOW,
                                                    ``addr``, ``buf_idx`` = return-buffer index,
                                                    ``full`` = 0
``rd_req_ready_i``       in     logic               arbiter transfer
``wr_req_valid_o``       out    logic               write granule offered (its data is complete)
``wr_req_o``             out    ``req_t``           as above, ``buf_idx`` = write-data slot,
                                                    ``full`` = every strobe of the granule set
``wr_req_ready_i``       in     logic               arbiter transfer: the granule is in the pool
``wr_lock_o``            out    logic               inside a multi-granule exclusive write burst
                                                    (registered): the arbiter grants only this port
``wslot_req_o``          out    logic               asks for a write-data slot (level)
``wslot_gnt_i``          in     logic               a slot is granted in this cycle
``wslot_idx_i``          in     ``[wslot_w-1:0]``   the granted slot
``wslot_free_valid_o``   out    logic               frees a slot whose granule is not written
``wslot_free_idx_o``     out    ``[wslot_w-1:0]``   that slot
``wd_valid_o``           out    logic               a complete granule for the write-data SRAM
``wd_o``                 out    ``wd_t``            ``slot``, ``poison`` = 0, ``strb``, ``data``
``wd_ready_i``           in     logic               SRAM write port transfer
``rob_alloc_valid_o``    out    logic               reserves one return-buffer entry
``rob_alloc_id_o``       out    ``[IW-1:0]``        for this AXI ID
``rob_alloc_ready_i``    in     logic               reservation transfer
``rob_alloc_idx_i``      in     ``[rob_w-1:0]``     the reserved entry, valid with ready
``rob_out_valid_i``      in     logic               a returned granule, per-ID order
``rob_out_i``            in     ``rob_out_t``       ``idx``, ``err``, ``data``
``rob_out_ready_o``      out    logic               granule taken (entry freed)
``snoop_valid_i``        in     logic               a write was inserted into the write pool
``snoop_addr_i``         in     ``dram_addr_t``     its granule address
``flt_decerr_o``         out    logic               one pulse per burst with a decode error
``flt_fw_o``             out    logic               a firewall violation (read, write or both)
                                                    in this cycle (section "Firewall")
``fw_evt_o``             out    ``elb_fw_evt_t``    registered violation records, ``[0]`` read,
                                                    ``[1]`` write, each with its valid bit
``st_ar_o``              out    ``[fifo_w:0]``      AR entries that arrived in ``core_clk`` at the
                                                     last edge (the AR FIFO's read-side arrivals)
``st_flush_o``           out    logic               the port's flush after an ``aresetn``
``st_alloc_first_o``     out    logic               a burst's first read granule reserves its entry
``st_derr_first_o``      out    logic               a burst's first read granule is a decode error
``st_rd_o``, ``st_wr_o``  out    logic               a read / write granule is handed to the arbiter
``st_rd_bytes_o``,       out    ``[sbw-1:0]``       its AXI bytes: beats in the granule times
``st_wr_bytes_o``                                    ``2^AxSIZE``; ``sbw`` = ``stat_bytes_w(CFG)``,
                                                    the width of the largest granule's count
                                                    (``min(256, GB)`` FIXED beats of the bus
                                                    width), checked at elaboration against the
                                                    events' ``ELB_STAT_BYTES_W``
``accept_hold_i``        in     logic               quiesce: hold AWREADY and ARREADY low
``port_idle_o``          out    logic               the hold is in effect on the AXI side and
                                                    every accepted burst is answered (B taken,
                                                    last R beat taken)
``port_busy_o``          out    logic               a burst is unanswered or AWVALID, ARVALID or
                                                    WVALID is high (activity, for ``qactive``)
``flt_perr_o``           out    logic               parity error of an AXI async FIFO entry at its
                                                    transfer (``core_clk`` pulse; B and R errors
                                                    cross from ``aclk``, errors within 3 ``aclk``
                                                    cycles of each other count once); the entry is
                                                    marked (below, "Async FIFO parity")
``afifo_inv_arm_i``      in     logic [4:0]         parity injection armed per async FIFO (0 AW,
                                                    1 W, 2 AR, 3 B, 4 R; safety monitor)
``afifo_inv_done_o``     out    logic               the injection was made (core side of the FIFO)
=======================  =====  ==================  ================================================

The ``st_*`` outputs feed the statistics counters of the register block (``doc/units/regs.rst``,
"Statistics counters"); they are decodes of existing handshakes and change no behaviour.

Handshake rules: every valid/ready pair transfers in a cycle where both are high; a valid, once
high, stays high with a stable payload until its transfer, with the one exception stated under
"Exclusive access" (an exclusive write granule that loses its reservation while it waits). The
port's valids never depend on the same channel's ready. Combinational paths into other units:
``rd_req_valid_o`` and ``rd_req_o.buf_idx`` follow ``rob_alloc_ready_i`` / ``rob_alloc_idx_i`` in
the cycle of the reservation; ``rob_out_ready_o`` follows ``rob_out_i``; ``wslot_req_o`` does not
depend on ``wslot_gnt_i``; ``wr_req_valid_o`` of an exclusive write granule follows
``snoop_valid_i`` / ``snoop_addr_i``.

Requirement on the snoop: ``snoop_valid_i`` pulses from a register, exactly one core cycle after
the write's transfer into the pool (not combinationally in the transfer cycle: the port uses the
current snoop in ``wr_req_valid_o``, and a same-cycle snoop would close a loop through the
arbiter).

Structure
---------

::

   aclk domain            |                      core_clk domain
                          |
   AW -> [async FIFO] ----+-> split (W) -> slot FIFO -> descriptor FIFO -> W assembly -> wd
   W  -> pack pairs -> [async FIFO] -----------------------------------------^          |
                          |                                                        done FIFO
                          |                                                            |
                          |                                   addr map (W) <-----------+
                          |                                        |
   B  <- [async FIFO] <---+---- B staging <---- write issue <------+ ----> wr_req, wslot_free
                          |                     (exclusive check, decode error, B)
   AR -> [async FIFO] ----+-> split (R) -> addr map (R) -> read issue -> rob_alloc, rd_req
                          |                                    |   (decode error, reservation set)
   R  <- unpack <- [async FIFO] <--- R rebuild <---------------+ <---- rob_out
                          |          (entry table, decode-error granule)

=========================  =========================================================================
module                     function
=========================  =========================================================================
``elb_port``               unit top: connects the parts, the two ``elb_addr_map`` instances
                           (``rtl/arb``), the request fields, the decode-error fault pulse, the
                           burst's AxPROT beside each split, the firewall events
``elb_port_fw``            firewall compare of one direction (one lane): region hits, deciding
                           region, verdict; two instances, beside the two address maps
``elb_port_cdc``           the five ``elb_fifo_async`` instances, W beat packing and R beat
                           unpacking in ``aclk``, the ``aclk`` reset synchronizers, the ``port_en``
                           synchronizer, the port reset handshake and flush control
``elb_port_w_pack``        ``aclk``: packs W beats into pairs for the W FIFO
``elb_port_r_unpack``      ``aclk``: shows the beats of an R FIFO entry one per cycle
``elb_port_split``         burst walk: one granule per cycle with its beat map (one instance per
                           direction)
``elb_port_wdata``         write-slot prefetch, granule descriptors, W beat placement into granules,
                           ``wd`` output, queue of data-complete granules
``elb_port_wr_issue``      write granules after the address map: exclusive check, decode errors,
                           ``wr_req``, slot free, B generation and staging
``elb_port_rd_issue``      read granules after the address map: decode errors, return-buffer
                           reservation, ``rd_req``, reservation set of exclusive reads
``elb_port_rresp``         return-buffer entry table, decode-error granule, R beat rebuild
``elb_port_excl``          exclusive monitor: ``excl_entries`` reservations, snoop clear
``elb_port_beat_step``     combinational: address of the next beat inside a granule
``elb_port_fw_log``        not inside ``elb_port``: one instance at the top collects the firewall
                           events of all ports (first and last record, count, lock count)
=========================  =========================================================================

Burst split
-----------

``elb_port_split`` walks an AXI burst granule by granule and hands out one granule record per
core cycle. It is used for AR (into the read address map) and for AW (into the write path).

Beat map
~~~~~~~~

Every granule carries a beat map that places its beats inside the granule:

=============  =====================================================================================
field          meaning
=============  =====================================================================================
``offs``       byte offset (``GOW`` bits) of the granule's first beat, unaligned if the burst is
``size``       AxSIZE (clamped to the bus width)
``wmask``      offset bits that advance from beat to beat: all ones for INCR and for WRAP
               bursts larger than a granule, ``wrap bytes - 1`` for WRAP bursts inside one
               granule, 0 for FIXED
``nbeats``     beats of the burst in this granule, 1 to ``GB``
=============  =====================================================================================

The address of the beat after the beat at offset ``a`` is (``elb_port_beat_step``)
``next(a) = (a & ~wmask) | (((a & ~(2^size - 1)) + 2^size) & wmask)``, and a beat at offset ``a``
uses bus word ``a[GOW-1:log2(SW)]`` of the granule. A read beat carries the whole bus word
(AXI: the master takes the byte lanes of its address and size); a write beat is merged into that
word under its strobes.

Walk
~~~~

With ``A`` the start address, ``S`` the size, ``B = 2^S`` and ``L = AxLEN + 1`` beats:

* **INCR** (and the reserved burst code 3): the first granule holds the beats from ``A`` to the
  granule end, ``min(L, (GB - (A mod GB aligned down to B)) / B)``; every further granule starts at
  offset 0 and holds ``min(remaining, GB / B)`` beats. The granule address advances by ``GB``
  inside the 4 KB page (address bits 12 and up are held).
* **WRAP**, ``L`` in {2, 4, 8, 16}, wrap size ``C = L * B``. If ``C <= GB`` the whole burst is one
  granule with ``wmask = C - 1`` (the beats wrap inside it). If ``C > GB`` the walk is the INCR
  walk with the granule address wrapping at the ``C``-aligned boundary; when ``A`` is not
  granule-aligned the start granule is visited twice, first from ``A`` to its end, last from its
  start up to ``A`` (two granule accesses of the same address, in order).
* **WRAP** with another length: handled as INCR (AXI does not allow it).
* **FIXED**: every beat is at address ``A``. A FIXED burst never crosses a granule boundary, so
  its beats are grouped into granule accesses of ``A``'s granule with ``wmask`` = 0 (every beat of
  a granule at offset ``offs`` = ``A mod GB``): ``min(remaining, GB)`` beats per granule, in beat
  order (one granule for ``L`` up to ``GB``; a 256-beat burst gives 4 granules in
  ``vision_main``, 8 in ``dashcam_lite``). For writes the beats of a granule are merged in beat
  order under their strobes: a later beat overwrites an earlier one in the lanes both set, lanes
  set only by an earlier beat keep its data, and the granule writes the union of the strobes;
  the DRAM content afterwards is the one of the beats written one after the other. For reads
  every beat of a granule returns the same bus word of one DRAM access: the beats are read
  together, which is one serialization AXI allows (no other access is ordered between the beats
  of one burst).

Records: system granule address (``A`` with the offset bits cleared, advanced as above), ID,
AxQOS, beat map, ``first`` / ``last`` granule of the burst, the exclusive flags (below) and
``AxLEN[3:0]`` for the exclusive match.

Stage and timing
~~~~~~~~~~~~~~~~

State machine: IDLE, BUSY. In IDLE the split takes the FIFO head in the first cycle it is shown
(it pops it whether or not the record is accepted): the first granule's record is formed
combinationally from the head and offered in that cycle (the fast path); if it is not accepted,
the burst is captured in the split's registers and the same record is offered from them in the
next cycles. In BUSY the records come from the registers, one per cycle while accepted; the split
returns to IDLE with the transfer of the last granule. So a granule record, once offered, stays
offered with a stable payload, and the first granule of an empty port reaches the address map in
the cycle the AR FIFO shows it. Rate: one granule per core cycle, a new burst in the cycle after
the last granule of the previous one (a one-granule burst per cycle).

Read path
---------

========================================  ===========================  ==========================
stage                                     depth                        state
========================================  ===========================  ==========================
AR async FIFO (handshake to head shown)   1 ``aclk`` edge, then 2 to   8 entries
                                          3 ``core_clk`` edges
split (first granule)                     0 (combinational)            IDLE / BUSY
address map and firewall (in parallel)    1 register                   ``elb_addr_map``
read issue: reservation and ``rd_req``    0 (combinational)            reservation held flag
return buffer (outside the port)          see ``doc/units/dbuf.rst``
R rebuild into the R async FIFO           0 (written at the edge)      R rebuild state
R async FIFO (written to head shown)      2 to 3 ``aclk`` edges        8 entries
R unpack                                  0 (``s_axi_r*`` from the     beat-of-pair flag
                                          FIFO head)
========================================  ===========================  ==========================

Read issue (``elb_port_rd_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A granule at the address map output is handled in one of three ways:

Here "decode error" stands for every granule answered without a DRAM access: a decode error
(``out_decerr_o``), an AR parity error and a firewall denial (section "Firewall");
``flt_decerr_o`` counts only the first kind.

1. **Blocked** while a decode-error granule is pending in ``elb_port_rresp`` and the granule has a
   decode error itself or has the pending granule's ID (it keeps the R order of that ID; see
   below). It waits at the map output.
2. **Decode error** (``out_decerr_o``): it gets no return-buffer entry and goes to no arbiter; it
   moves into the pending decode-error register of ``elb_port_rresp``, which answers its beats with
   SLVERR. ``flt_decerr_o`` pulses for the first decode-error granule of a burst.
3. **Normal**: ``rob_alloc_valid_o`` with the ID; in the cycle of the reservation transfer the
   entry index is written with the granule's beat map into the entry table and ``rd_req_valid_o``
   rises in the same cycle with ``buf_idx`` = that index (from ``rob_alloc_idx_i``; in later cycles
   from a register). The granule leaves the map output with the ``rd_req`` transfer. A request
   never reaches the arbiter without its return-buffer entry.

Exclusive reads set their reservation in the cycle of the reservation transfer (see "Exclusive
access").

R rebuild (``elb_port_rresp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* **Entry table**, one line per return-buffer entry: valid, stale, ID, beat map, ``last``,
  ``exokay`` (EXOKAY to be answered). Written at the reservation, cleared when the granule leaves
  ``rob_out``.
* **Sources**: ``rob_out`` (granules in per-ID reservation order, IDs interleaved as the return
  buffer chooses) and the pending decode-error granule.
* **Beats**: a granule's beats are written into the R FIFO two per entry (both from the same
  granule, same ID and response); the last entry of a granule holds one beat when ``nbeats`` is
  odd. The first entry of a granule is formed combinationally from ``rob_out_i`` and the entry
  table line of ``rob_out_i.idx``; later entries of the same granule come from the rebuild state
  (beat count, next beat offset). ``rob_out_ready_o`` is high in the cycle the granule's last entry
  is written, so a granule with at most two beats leaves in one cycle.
* **Response**: SLVERR for every beat of a granule with ``rob_out.err`` (uncorrectable or poisoned
  data, return-buffer parity error, read timeout) or of a decode-error granule (data 0); otherwise
  EXOKAY for a supported exclusive read, else OKAY. RLAST on the last beat of the burst's last
  granule.
* **Decode-error ordering**: the pending decode-error granule (ID ``X``) is eligible when no
  valid, non-stale table line has ID ``X`` (every earlier granule of ``X`` has left). Granules of
  ``X`` that come after it are held at the map output (case 1 above), so no later granule of
  ``X`` can overtake it. The eligibility is registered (a 32 x 8-bit compare in ``vision_main``).
  Between granules the rebuild takes the eligible decode-error granule before ``rob_out``.
* State machine: IDLE, ACTIVE (a granule partly written, source held). A granule is never
  interleaved with another inside the R FIFO.

Write path
----------

========================================  ===========================  ==========================
stage                                     depth                        state
========================================  ===========================  ==========================
AW async FIFO                             2 to 3 ``core_clk`` edges    8 entries
split (W) + slot                          0 (combinational)            IDLE / BUSY
descriptor FIFO                           1                            4 entries
W async FIFO (pairs of beats)             2 to 3 ``core_clk`` edges    8 entries
W assembly                                0 (merged at the close)      current granule
``wd`` output register                    1                            1 granule
done FIFO (after the ``wd`` transfer)     0 (fall-through)             2 entries
address map and firewall (in parallel)    1 register                   ``elb_addr_map``
write issue: ``wr_req``                   0 (combinational)            burst response
B staging FIFO                            0 (fall-through)             2 entries
B async FIFO                              2 to 3 ``aclk`` edges        8 entries
========================================  ===========================  ==========================

Write-data slots
~~~~~~~~~~~~~~~~

Every write granule takes one write-data slot before any of its W beats is consumed. The port
prefetches: ``wslot_req_o`` is high while the split offers a write granule and the port holds no
spare slot; every ``wslot_gnt_i`` puts ``wslot_idx_i`` into a 4-entry slot FIFO (fall-through, so a
slot granted in a cycle is used in that cycle). The grant of ``elb_dbuf`` is combinational from the
request, so the port holds at most one spare slot between bursts; the quota
(``csr.port.wr_quota``) is enforced by ``elb_dbuf`` and counts spare slots too. A split record
passes into the descriptor FIFO (4 entries) together with a slot; the quota bounds how far W
placement can run ahead of the W data. A slot stays counted until the safety monitor releases it:
after the write's issue, its CRC window ``Wc`` with the write-CRC retry on (``doc/units/safety.rst``,
"Write-CRC retry"). The release depends on time alone, so a port at its quota waits at most that
window plus its oldest write's issue; software sizes ``PORT_CFG[p].WR_QUOTA`` for the write rate it
wants, about ``Wc`` cycles of writes more with the retry on.

W beats and their placement (``elb_port_wdata``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``aclk``: ``elb_port_w_pack`` packs W beats into entries of two beats (beats ``2k`` and ``2k + 1``
  of a burst); an entry never spans WLAST, so the last entry of a burst with an odd beat count
  holds one beat. ``s_axi_wready`` is the W FIFO's ready.
* ``core_clk``: the assembly holds the current granule (descriptor, strobes, data, beats taken,
  offset of the next beat). Per cycle it takes the one or two beats the W FIFO head still holds:
  both into the current granule; or, when the first beat completes the current granule, the
  second beat starts the next descriptor in the same cycle, if that descriptor is in the FIFO and
  has more than one beat. At most one granule is completed per cycle; when that rule or a
  missing descriptor stops the second beat, it is taken in a later cycle (a flag remembers that
  the entry's first beat is used).
* A completed granule is merged into the ``wd`` output register (``slot``, ``strb``, ``data``,
  ``poison`` = 0) with its record; ``wd_valid_o`` is high while the register is full and the done
  FIFO has room. At the ``wd`` transfer the record (granule address, ID, QoS, slot, ``full`` =
  AND of the strobes, ``first``, ``last``, exclusive flags, drop flag) enters the done FIFO, which
  feeds the write address map. Only then is the granule offered on ``wr_req``.

Write issue and B (``elb_port_wr_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A granule at the write address map output is:

* **dropped locally** (``wslot_free_valid_o`` with its slot, no DRAM write) when it has a decode
  error (also an AW parity error or a firewall denial), when its burst is an unsupported
  exclusive write (drop flag), or when it is an exclusive write whose check fails in this cycle;
* otherwise **offered** on ``wr_req``; its transfer puts it into the write pool.

B: when a burst's last granule is transferred or dropped, its response (ID, BRESP) enters the
B staging FIFO (2 entries, fall-through into the B async FIFO). The last granule is offered or
dropped only while the staging FIFO has room, so B never blocks a granule that is already
offered. Since the whole write path keeps AW order, B responses leave in AW order (and so in
order per ID), each after every granule of its burst is in the pool or dropped, and after the
burst's last W beat.

BRESP: SLVERR when any granule of the burst had a decode error or was denied; else EXOKAY for a
successful exclusive write; else OKAY (also for a failed or unsupported exclusive write, which
writes nothing).

Exclusive access
----------------

``elb_port_excl`` holds ``CFG.excl_entries`` reservations, each {valid, ID, start offset, size,
``AxLEN[3:0]``, granule count ``NG``, and ``NGMAX`` granule slots of {set, DRAM granule
address}}, ``NGMAX = max(1, 128 / GB)`` (2 in ``vision_main``, 4 in ``dashcam_lite``). With
``csr.port.excl_en`` = 0 the port has no exclusive support: AxLOCK is ignored, exclusive reads
answer OKAY, exclusive writes are normal writes with OKAY (the AXI rule for slaves without
exclusive support). ``csr.port.excl_en`` is sampled when a burst is split.

Supported exclusive burst (checked at the split, for AR and AW alike), which is every exclusive
burst the AXI rules allow (AMBA AXI Protocol Specification, "Exclusive accesses": the number of
bytes a power of two up to 128, the address aligned to it, at most 16 beats): AxLOCK = 1,
``L = AxLEN + 1`` in {1, 2, 4, 8, 16}, FIXED only with ``L`` = 1, AxSIZE not above the bus width
(a larger AxSIZE, a master error, makes the burst unsupported), the total ``L * 2^S`` bytes at
most 128, and the start address aligned to the total. Aligned to its own power-of-two size, the
burst lies in one granule when the total is at most ``GB``, and otherwise covers
``NG = total / GB`` whole granules (at most ``NGMAX``). A burst that breaks the rules (AxLOCK with
another length, more than 128 bytes, a misaligned start), and a FIXED exclusive burst of more
than one beat (outside the use the protocol's guidance allows, as an interconnect downsizer may
split it), is answered as AXI requires of a slave for an exclusive access it does not support:
its read answers OKAY (no reservation), its write answers OKAY and writes nothing (slots freed).

* **Exclusive read**: each granule acts on the monitor in the cycle of its return-buffer
  reservation transfer, with its DRAM address from the map. The first granule of the burst takes
  a reservation for its ID (replacing that ID's reservation; else a free one; else the
  round-robin victim) and sets slot 0; each later granule sets the next slot of its ID's valid
  reservation (none: nothing happens). A snoop to the address being set in that cycle leaves the
  reservation invalid. The reservation covers a granule from the cycle its slot is set. Its R
  beats answer EXOKAY (SLVERR where the granule has an error; a decode error sets no
  reservation).
* **Exclusive write** of one granule: checked at the write issue, every cycle it is at the map
  output: it passes when a valid reservation matches ID, the DRAM address of slot 0, offset, size
  and ``AxLEN[3:0]``, has all ``NG`` slots set, and ``snoop_valid_i`` of this cycle carries none of
  its slot addresses. It is offered on ``wr_req`` only while it passes; at its transfer it is in
  the pool (EXOKAY) and the reservation is cleared. In a cycle where it fails it is dropped (OKAY,
  slot freed, nothing written).
* **Exclusive write of several granules**: the write issue collects the granules of the burst
  from the map output into a buffer of ``NGMAX - 1`` granules (nothing offered) until the last
  granule is at the map output; then all data of the burst is in its slots. The first granule is
  checked and offered as a single-granule exclusive write. At its transfer the reservation is
  cleared and the port raises ``wr_lock_o`` (a register) until the transfer of the last granule;
  the other granules are offered in the following cycles, held until transferred, and written
  without a further check: the arbiter grants only this port's writes while the lock is high, so
  no other write enters the pool between the granules, and the check of the first granule holds
  for the whole burst (the later granules have the DRAM addresses of the reservation's slots,
  since the write has the read's start, size and length and the map is only changed while the
  channel is quiesced). When the first granule fails, every granule of the burst is dropped
  (OKAY, slots freed, nothing written). A decode error on a granule of the burst makes the
  burst a normal decode-error write (SLVERR, nothing written; the aligned burst lies in one MiB,
  so all its granules are decode errors).
* **Software rule**: the collected granules hold their write-data slots until the last granule
  of the burst arrives, so a port's slot quota (``PORT_CFG[p].WR_QUOTA``) must be at least
  ``NGMAX`` (2 in ``vision_main``, 4 in ``dashcam_lite``; the reset value is 8) for multi-granule
  exclusive writes; with a smaller quota such a write waits for a slot that only its own
  completion frees.
* **Snoop**: every reservation with a set slot whose address equals ``snoop_addr_i`` is cleared
  when ``snoop_valid_i`` is high (writes of every port, including this port's own writes).
* On a port reset (see Reset) every reservation is cleared.

Race freedom. The pools are the point of serialization; the snoop of a write inserted in cycle
``t`` arrives in ``t + 1``. (a) Reservation set: the set of a granule happens at or before that
granule's read insertion, and every write inserted at or after the set cycle is seen by the
reservation (its snoop comes in the set cycle or later), so a write ordered after the exclusive
read's granule always clears it; a write ordered before it may clear it too (a spurious failure,
which AXI allows). A write to a later granule of the burst that enters the pool before that
granule's read is ordered before the read of that granule, so it does not need to clear. (b)
Write check: the check is evaluated in the transfer cycle ``t`` of the (first) granule itself,
from the reservation register (writes inserted up to ``t - 2``) and the current snoop (writes
inserted in ``t - 1``); only one write enters the pool per cycle, so no write can come between
the check and the insertion, and the lock keeps every other write out until the burst's last
granule is in. Two ports racing exclusive writes to one granule: the first inserted clears the
other's reservation before the other can be inserted.

The exception to the handshake rule: an exclusive write granule offered on ``wr_req`` whose check
fails before its transfer (a snoop to its address while it waits for the arbiter) is withdrawn:
``wr_req_valid_o`` falls without a transfer. A check at the first offer instead of the transfer
would let a competing write enter the pool between check and insertion. The port arbiter is
combinational and changes state only on transfers, so a withdrawal is functionally harmless; its
valid-hold assertion on the write side allows it. The later granules of a locked burst are never
withdrawn.

Firewall
--------

Every port checks each granule against a table of address regions before the granule can reach
the arbiter. The table is the same for all ports (registers ``FW_BASE``, ``FW_LIMIT``,
``FW_ATTR``, doc/registers.rst, "Address firewall"); each region gives read and write permission
per port. ``elb_port_fw`` is the compare, one instance per port with one lane per direction.

Regions
~~~~~~~

``NR = CFG.fw_regions`` regions (16 in ``vision_main``, 8 in ``dashcam_lite``), numbered 0 to
``NR - 1``. Each region ``r`` has:

=============  ==========================================================================
field          meaning
=============  ==========================================================================
``EN``         the region takes part in the decision
``BASE``       first 4 KB page of the region: system address bits 39:12 of its first byte
``LIMIT``      last 4 KB page of the region, inclusive (bits 39:12 of its last byte)
``RD[p]``      port ``p`` may read the region
``WR[p]``      port ``p`` may write the region
``SEC``        secure only: an access with AxPROT[1] = 1 (non-secure) is denied
``LOCK``       the region's registers ignore writes until reset (doc/registers.rst)
=============  ==========================================================================

Region 0 is the background: it has no ``BASE`` and ``LIMIT`` and contains every address.
Region ``r >= 1`` contains page ``P`` when ``BASE <= P <= LIMIT`` (unsigned; a region with
``LIMIT < BASE`` contains nothing). Reset state: region 0 enabled, ``RD`` and ``WR`` set for every
port, ``SEC`` = 0; every other region disabled. So at reset nothing is denied and the port
behaves as without a firewall.

Decision
~~~~~~~~

The check uses the **system address**, the AXI address before the address map, so regions are
ranges of the SoC's address space and do not depend on the map registers. The unit of the
decision is the granule the split emits (granule-aligned address ``G``, ``GB`` bytes).

* **Containing.** A region contains a granule when the granule's whole byte range
  ``[G, G + GB - 1]`` lies in ``[BASE * 4096, LIMIT * 4096 + 4095]``. Region bounds are 4 KB
  aligned and a granule never crosses a 4 KB boundary, so this is the same as the granule's page
  ``P = G[AW-1:12]`` lying in ``[BASE, LIMIT]``; only the page is compared. A granule counts as a
  whole: a narrow beat inside it is decided by the granule's page like every other byte of it.
* **Deciding region.** The highest-numbered enabled region that contains the granule decides
  (region 0, when enabled, contains every granule). When no enabled region contains it (region 0
  disabled), it is denied and the log shows region 0.
* **Permission.** With ``d`` the deciding region, a read granule of port ``p`` is allowed when
  ``RD[p]`` of ``d`` is set, a write granule when ``WR[p]`` of ``d`` is set, and in both cases
  only when ``SEC`` of ``d`` is 0 or the burst's AxPROT[1] is 0 (secure). AxPROT[0]
  (privileged) and AxPROT[2] (instruction) are carried and logged but not checked. A lower
  region never overrides a denial of a higher one.
* **Precedence.** A granule whose AW or AR FIFO entry had a parity error is answered as a decode
  error (section "Async FIFO parity"), and a granule at or above the capacity is a decode error;
  neither is counted as a firewall violation, whatever the table says. A region may extend past
  the capacity; that part is decode errors.
* **Exclusive write bursts of several granules** (at most 128 bytes aligned to their size, so in
  one 4 KB page) take the verdict of their first granule for all their granules, so that the
  collect-and-lock sequence of "Exclusive access" never sees a burst in part denied.
* **Other bursts** are decided granule by granule. Every granule of one burst lies in one 4 KB
  page (the split keeps an INCR burst inside its page), so under an unchanged table a burst is
  allowed or denied as a whole; only a table change while the burst is split can divide it
  (below, "Region changes").

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

The read lane sits beside the read address map, the write lane beside the write address map.
Each lane is combinational on the system address at the map's input (the split's record for
reads, the done FIFO's head for writes) and on the burst's AxPROT; its result (deny, deciding
region) is written into the address map's output register together with the DRAM address (it
travels in the map's payload). So the firewall adds **no cycle** to either path: the isolated
read still reaches ``rd_req_valid_o`` in the cycle after the AR FIFO shows the burst, and the
read latency budget of doc/architecture.rst is unchanged. The rate stays one read and one write
granule per core cycle per port; a stall at the map output holds the verdict with the granule.

Logic of one lane: per region two ``PW``-bit magnitude compares of the page (``PW = AW - 12``:
22 bits in ``vision_main``, 20 in ``dashcam_lite``), in parallel, against ``BASE`` and
``LIMIT``; register bits above ``PW`` are reduced to two flags per region from the registers
alone (a base above the address space: the region contains nothing; a limit above it: no upper
bound). Per region the hit is ``EN`` AND both compares; the permission bit of the region for
this port and direction AND the secure check are formed from the registers and AxPROT[1] beside
the compares. A highest-index select over the ``NR`` hits (a priority mask, 4 levels for 16
regions) takes the deciding region's permission and encodes its index. Depth, counted in 2-input
gate levels: about 7 for a 22-bit compare (a log-depth comparator), 1 for the hit, 4 for the
highest-index mask and 2 for the OR of the selected permission, about 14 in all; the map's
bit select beside it is a 64:1 mux (6 levels) and an XOR. The lane's inputs (split record or
done FIFO head, registers) are all flops or short paths from flops. One read lane of
``vision_main`` mapped alone (Yosys, then ABC with a 1,000 ps target on the ASAP7 RVT slow-corner
libraries, no wires) has 2,547 cells, 176 um^2, and a longest path of 19 cells, 864 ps, from the
address to the region index; the compare has not been through the project's synthesis flow.

Area: ``NR`` x 2 page compares per lane, two lanes per port: ``vision_main`` 6 x 2 x 16 x 2 =
384 compares of 22 bits, ``dashcam_lite`` 2 x 2 x 8 x 2 = 64 of 20 bits, plus a ``NR``-input
select per lane. The register table is shared by all ports and both lanes; the per-port
permission bits are taken from it by the port's index (constant wiring). Nothing scales with pool
entries, banks or payload width. The two directions have a lane each instead of sharing one:
a port can offer a read and a write granule in the same cycle (single-granule bursts on AR and AW
together), and one shared lane would halve that rate.

Denied granules
~~~~~~~~~~~~~~~

A denied granule never reaches the arbiter or the pools; it takes the decode-error path of
"Read issue" and "Write issue and B":

* **Read**: it takes no return-buffer entry; it moves into the pending decode-error register of
  ``elb_port_rresp`` and its beats are answered with data 0 and SLVERR (RLAST as usual). The
  per-ID order of that path holds: later granules of the same ID wait behind it at the map
  output, other IDs pass. The other granules of the burst keep their own verdict, data and
  response. A denied exclusive read sets no reservation (its beats are SLVERR, not EXOKAY), so
  a following exclusive write fails.
* **Write**: its W beats are taken and placed into its slot as for every granule (the slot was
  given at the split; the verdict is made when the granule's data is complete); then its slot
  is freed on ``wslot_free`` and nothing enters the write pool (no DRAM write, no snoop of the
  exclusive monitors). Its burst's B is SLVERR, posted after the burst's last granule as for a
  decode error. Granules of the same burst that were allowed are written. A denied exclusive
  write (every granule denied by the first one's verdict) writes nothing, answers SLVERR and
  leaves the reservations as they were.
* A denied access is therefore answered like a decode error on the AXI side; the log and the
  fault class tell them apart.

Region changes
~~~~~~~~~~~~~~

The region registers are not shadowed: a register write takes effect in the core cycle after
the register file performs it (doc/units/regs.rst), for every granule compared from that cycle
on. A granule already compared keeps its verdict (it is in the map output register or past it).
A read granule is compared when the split emits it; a write granule when its data is complete
and it reaches the write map, so a write whose W data arrives after the change is checked
against the new table. A burst being split while the table changes may have its first granules
decided by the old table and the rest by the new one (except an exclusive write burst of several
granules). Software that needs a clean switch for a port stops its traffic first (``PORT_EN``
or the masters), changes the regions, and restarts it.

Violation log and fault
~~~~~~~~~~~~~~~~~~~~~~~

A **violation** is one denied granule, taken at the map output (a denied read moving into the
pending decode-error register, a denied write dropped). Each port reports up to one read and one
write violation per core cycle on ``fw_evt_o`` (registered, one cycle after the map output), with
the record:

==============  ===========================================================================
field           value
==============  ===========================================================================
address         system byte address of the granule's first beat (``G`` plus the beat map
                offset; AxADDR for a burst's first granule), bits up to 39
port            the port index
ID              the AXI ID
direction       0 read, 1 write
region          the deciding region (0 when no enabled region contains the granule)
AxPROT          the burst's AxPROT; bit 1 is the secure bit (1 = non-secure access)
==============  ===========================================================================

``elb_port_fw_log`` (one instance at the top) collects the events of all ports. In one cycle
several ports, and both directions of a port, may report; their order is port 0 read, port 0
write, port 1 read, port 1 write, and so on.

* ``FW_FIRST_*``: the first violation after the log was cleared (the earliest in that order in
  the cycle of the first violations); held until ``FW_LOG_STATUS.VALID`` is written with 1.
* ``FW_LAST_*``: the last violation (the latest in that order of the last cycle with
  violations); valid while ``FW_LOG_STATUS.VALID`` is 1.
* ``FW_CNT``: the number of violations since the clear, every one counted (up to two per port and
  cycle), saturating at 2^32 - 1.
* Clear: writing 1 to ``FW_LOG_STATUS.VALID`` clears ``VALID`` and ``FW_CNT``; violations of the
  clear's cycle are logged after the clear (the first of them becomes ``FW_FIRST``).
* Records and count are visible in the registers two core cycles after the violation (the port's
  event register and the log's register).

Fault: class ``FIREWALL`` (12) of the safety monitor (doc/units/safety.rst, "Fault reporting"),
one source bit per port (``flt_fw_o``, in the cycle of the violation, like ``flt_decerr_o``): a
port's read and write violations of one cycle are one event in ``FAULT_CNT[12]``, while
``FW_CNT`` counts both. Its class (correctable or uncorrectable) is ``FW_CTRL.FAULT_UE``; its
interrupt is the fault interrupt of the class, enabled by ``IRQ_ENABLE.FAULT`` bit 12.

Modules and interfaces
~~~~~~~~~~~~~~~~~~~~~~

``elb_port_fw`` (one lane, combinational, no clock): parameters ``CFG``, ``PORT_IDX`` and ``WRITE``
(0 read lane, 1 write lane); inputs ``fw_i`` (``elb_pkg::elb_fw_cfg_t``, the table from the register
block's ``fw_o``), ``addr_i`` (``[AW-1:0]``, the granule's system address; bits below 12 are not
used) and ``prot_i`` (``[2:0]``, the burst's AxPROT); outputs ``deny_o`` and ``region_o``
(``[ELB_FW_REGION_W-1:0]``, the deciding region, 0 when none). Regions at or above
``CFG.fw_regions`` and the ``BASE`` / ``LIMIT`` of region 0 are not looked at. Elaboration check:
``1 <= CFG.fw_regions <= ELB_MAX_FW_REGIONS`` (16) and ``CFG.axi_addr_w`` above 12.

``elb_fw_cfg_t`` (``elb_pkg``): ``region[16]`` of ``elb_fw_region_t`` {``wr[8]``, ``rd[8]``,
``lock``, ``sec``, ``en``, ``limit[28]``, ``base[28]``} (page numbers, address bits 39:12),
``fault_ue``, ``log_clr`` (pulse), ``lock_ign`` (pulse).

``elb_fw_evt_t`` (``elb_pkg``): ``valid``, ``addr[40]``, ``port[3]``, ``write``, ``prot[3]``,
``region[4]``, ``id[16]`` (fields wider than the configuration are zero-extended).

``elb_port_fw_log`` (core clock, at the top): parameter ``CFG``; inputs ``evt_i`` (``[NP-1:0][1:0]``
of ``elb_fw_evt_t``, index 0 read, 1 write), ``clr_i`` (``fw_o.log_clr`` of the register block),
``lock_ign_i`` (``fw_o.lock_ign``); output ``sts_o`` (``elb_fw_sts_t``: ``valid``, ``first``,
``last``, ``cnt``, ``lock_cnt``), registered: an event at its input in cycle ``t`` is in ``sts_o``
at ``t + 1``.

Asynchronous crossings
----------------------

================  ==========  ============================================  =====================
FIFO              direction   entry                                         bits (vision / dash)
================  ==========  ============================================  =====================
AW, AR            to core     ID, address, len, size, burst, lock, QoS,     63 / 55
                              AxPROT
W                 to core     two beats {data, strobes}, ``two``, ``last``  578 / 146
B                 to aclk     ID, BRESP                                     10 / 4
R                 to aclk     ID, two beats of data, ``two``, ``last``,     524 / 134
                              RRESP
================  ==========  ============================================  =====================

All five are ``elb_fifo_async`` (Gray pointers, 2-flop synchronizers, flop storage, depth
``CFG.axi_fifo_depth`` = 8, full rate on both sides). They are the only multi-bit crossings. Single
bits: ``csr.port.port_en[PORT_IDX]`` and ``accept_hold_i`` into ``aclk`` through ``elb_sync_bit``;
``port_idle_o`` and ``port_busy_o`` from ``aclk`` flops into ``core_clk`` through ``elb_sync_bit``
(2 flops); resets as below.

Async FIFO parity
~~~~~~~~~~~~~~~~~

Every entry of the five FIFOs carries 2 parity bits (``elb_fifo_async`` ``PARITY_W`` = 2). An
entry whose parity is wrong at its read-side transfer is counted on ``flt_perr_o`` and marked, so
that the port does no DRAM access with it and answers an error (safety monitor specification,
"RAM parity"):

* AR: the burst carries ``perr`` through the split and is answered as a decode error (SLVERR on
  every R beat, data 0, no DRAM access); ``flt_decerr_o`` is not counted for it.
* AW: the burst carries ``perr`` through the split and is answered as a decode error (W beats
  taken, slots freed, nothing written, BRESP SLVERR); ``flt_decerr_o`` is not counted for it.
* W: the granule the entry's beats belong to is written into its slot with ``poison`` = 1 (DRAM
  gets the poison check pattern), the burst's other granules as usual, and its BRESP is
  SLVERR.
* B: ``s_axi_bresp`` is SLVERR while the entry is shown. R: ``s_axi_rresp`` is SLVERR on the
  entry's beats.

Injection (``afifo_inv_arm_i[c]``, from the safety monitor, in ``core_clk``): for AW, W and AR the
next entry read on the core side has its check inverted (``rd_par_inv_i``), for B and R the next
entry written on the core side has its stored parity inverted (``wr_par_inv_i``);
``afifo_inv_done_o`` pulses at that transfer.

Outstanding bursts (``aclk``): a counter of AW handshakes not yet answered by a B handshake and one
of AR handshakes not yet answered by the R handshake with RLAST (9 bits each; the FIFOs, the
burst tables and the response FIFOs bound them far below that). The idle flop is set when the
synchronized hold is 1 and both counters are zero after the cycle's handshakes; as AWREADY and
ARREADY are low from the cycle the synchronized hold is 1, once the idle flop is seen in
``core_clk`` no burst is accepted until the hold falls. The busy flop is set when a counter is not
zero or AWVALID, ARVALID or WVALID is high. Both are reset by the port's ``aclk`` reset, so a port
held in reset reports neither. W beats sent ahead of an AW that the hold keeps back wait in the W
FIFO for their AW: they make no DRAM access, so they keep the port busy but not from idle.

Throughput
----------

* Core clock 400 MHz against ``aclk`` 500 MHz: the W and R FIFOs carry two beats per entry, so
  the core side moves up to two beats per cycle (800 M beats/s) against one beat per ``aclk`` on
  the AXI side (500 M beats/s).
* W accepts one beat per ``aclk`` without bubbles in steady state, for every burst whose granules
  hold at least two beats each: INCR and WRAP of any size and alignment (after the first and last
  granule) and FIXED bursts of two or more beats (up to ``GB`` beats per granule). The core side
  completes at most one granule per cycle, so only granules of one beat run at one beat per core
  cycle (80 % of the ``aclk`` rate): single-beat bursts, a one-beat first or last granule of an
  unaligned INCR burst, and the last granule of a FIXED burst with ``L mod GB`` = 1. For
  single-beat bursts this is the limit of the architecture: one write granule per core cycle into
  the arbiter and the pool, and each single-beat burst is a granule of its own.
* R delivers one beat per ``aclk`` without bubbles in steady state, on the same condition: an R
  FIFO entry never spans two granules, so granules of one beat give one-beat entries and run at
  one beat per core cycle (one read granule per core cycle into the pool).
* Requests: one read and one write granule per core cycle into the arbiter (one burst per
  cycle for bursts of one granule).

Latency (isolated read, empty port)
-----------------------------------

The port's share of the isolated-read budget of the architecture: the AR FIFO (one ``aclk`` edge,
after which the written entry's pointer crosses, so that an entry a port reset cuts is never
shown, then 3 core cycles at most: the row of 4 of the architecture's "Latency budget"), split
and address map (1 cycle: the split is combinational from the FIFO head into the map register;
``rd_req_valid_o`` is high in the cycle after the AR FIFO shows the burst, as the return buffer
has a free entry), and on the return the R path after ``rob_out``: the first R FIFO
entry is written at the end of the cycle ``rob_out_valid_i`` rises and is shown on
``s_axi_rvalid`` 2 to 3 ``aclk`` edges later (R FIFO). The return buffer's bypass shows a fill on
``rob_out`` in its own cycle, so this R path is the whole "return buffer and R async FIFO to aclk"
stage: 3 ``aclk`` edges at most, under 3 core cycles, against 4 in the budget.

Errors and responses
--------------------

===================================================  ==============================================
case                                                 response
===================================================  ==============================================
read granule denied by the firewall                  as a decode error of that granule;
                                                     ``flt_fw_o``, logged, no ``flt_decerr_o``
write granule denied by the firewall                 W beats taken, slot freed, nothing written;
                                                     BRESP SLVERR; ``flt_fw_o``, logged
read of an address at or above the capacity          SLVERR on every beat of the granule, data 0,
                                                     no DRAM access, no return-buffer entry; in
                                                     order with the ID's other granules;
                                                     ``flt_decerr_o`` once per burst
write of an address at or above the capacity         W beats taken, slot freed, nothing written;
                                                     BRESP SLVERR; ``flt_decerr_o`` once per burst
granule returned with ``err``                        SLVERR on the beats of that granule
AW or AR entry with a parity error (async FIFO)      as a decode error of the whole burst;
                                                     ``flt_perr_o``, no ``flt_decerr_o``
W entry with a parity error                          granule written poisoned, BRESP SLVERR
B or R entry with a parity error                     BRESP or RRESP of the entry SLVERR
exclusive read, supported, ``excl_en``               EXOKAY, reservation set
exclusive read, unsupported, or ``excl_en`` = 0      OKAY, normal read
exclusive write, reservation held at the transfer    EXOKAY, written
exclusive write, no matching reservation             OKAY, nothing written
exclusive write, unsupported burst, ``excl_en``      OKAY, nothing written
exclusive write, ``excl_en`` = 0                     OKAY, written as a normal write
WRAP with a length other than 2, 4, 8, 16            executed as INCR
INCR crossing a 4 KB boundary (master error)         the address wraps inside its 4 KB page
AxSIZE above the bus width (master error)            executed with the bus width
===================================================  ==============================================

A decode error is per granule, so a burst whose granules straddle the capacity (only possible
when ``csr.map.capacity_mb`` changes under traffic) answers SLVERR on the beats of its granules
above the capacity and on its whole B. Write timeouts are detected in the pools; read timeouts in
the return buffer (they arrive as ``err``).

Reset
-----

Resets: ``rst_n`` (core, from the top), ``aresetn`` (the port's ``aclk`` domain, raw). No
``aclk``-side reset reaches a ``core_clk`` flop: the core side of the port, the core sides of the
five FIFOs and everything behind them are reset by ``rst_n`` only, and see a port reset only
through a synchronizer, as a level that changes at ``core_clk`` edges. Inside the port:

* In ``aclk``: an ``elb_rst_sync`` of ``aresetn & rst_n`` resets the ``aclk``-side logic (W
  packing, R unpacking, outstanding-burst counts, the ``port_en`` and hold synchronizers); one of
  ``rst_n`` alone resets the flops that outlive a port reset (the acknowledge synchronizer, the
  parity-error toggle and its spacing counter). The FIFOs are reset by ``rst_n`` only (both
  sides together).
* A port reset is a four-phase handshake. ``stop_req`` (an ``aclk`` flop) is set at once by the
  ``aclk``-side reset and crosses into ``core_clk`` through an ``elb_sync_bit``; there it sets
  ``hold`` (a ``core_clk`` flop, set synchronously). ``hold`` crosses back into ``aclk`` as the
  acknowledge, which clears ``stop_req`` once the ``aclk`` side is out of reset. ``hold`` falls
  when ``stop_req`` is no longer seen, the core side is drained (below) and every FIFO is empty
  as the core side sees it; the ``aclk`` side runs again when the acknowledge falls.
* While ``stop_req`` or the acknowledge is high, the ``aclk`` sides of the FIFOs are stopped: the
  port accepts nothing (``awready``, ``wready``, ``arready`` low) and answers nothing
  (``bvalid``, ``rvalid`` low), and B and R entries are taken and discarded. The AW, AR and W
  FIFOs show an entry to ``core_clk`` one ``aclk`` edge after its write, so an entry whose write
  the reset cuts (AXI lets the master's valid fall with the reset at any time) is withdrawn and
  never seen.
* ``flush`` is ``hold``. While ``flush`` is high the core sides of the AW, AR and W FIFOs show
  nothing and discard their entries (the master's bursts not yet taken by the core side are
  abandoned), and the core side drains the bursts it took before the reset:

  - the splits finish the granule they offer and take no more; the W split's records are taken
    and discarded (no slot);
  - the W assembly completes every descriptor it holds at once, without waiting for W beats, as a
    dropped granule (written into its slot with the strobes it has, then freed);
  - granules already at the address maps complete: complete writes are inserted and written,
    reads take their return-buffer entry and are issued; a read granule with a decode error is
    taken and discarded, and exclusive reads set no reservation;
  - B responses are discarded; the pending decode-error granule is discarded; every return-buffer
    granule that comes back is taken and discarded, and every table line that is valid during the
    flush is marked stale, so that its granule is discarded also after the flush;
  - exclusive reservations are cleared.

  Drained: splits idle, descriptor and done FIFOs empty, no current granule, ``wd`` register
  empty, both address maps empty, no pending decode-error granule, no R rebuild in progress; and
  every FIFO empty (AW, AR, W discarded by the core side, B and R taken by the stopped ``aclk``
  side), so no entry written before the reset is left when traffic runs. A new AXI request
  reaches the core side only after the acknowledge has fallen in ``aclk``, several cycles after
  ``flush`` falls.
* ``test_mode_i`` = 1 makes the reset synchronizers pass their inputs (scan).

Behaviour:

* **Core and ``aclk`` reset together** (the normal case): everything is reset; after both
  releases the port drains nothing, clears ``hold`` and runs.
* **``aresetn`` alone, under traffic**: the master's bursts in flight are abandoned. Write
  granules whose data was complete before the reset may still be written; granules without their
  data are not written; no B response is given for a burst accepted before the reset. Reads
  already issued complete inside the controller and their data is discarded; no R beat of them is
  given. Slots and return-buffer entries are all returned. The port accepts new requests only
  after the drain.
* **``rst_n`` alone**: the whole core (pools, buffers, scheduler) is reset together with the
  port's core side and ``hold``; the FIFOs and the ``aclk`` side are reset with it, and the port
  runs after the handshake of the release. The master's
  bursts in flight get no response and must be abandoned by the master (the SoC resets the AXI
  masters of a port with the core). New bursts run after the release.
* A reset pulse on ``aresetn`` of any length is caught (``stop_req`` holds it until
  acknowledged); a new ``aresetn`` during a flush is served by the same flush or by a new
  handshake. ``csr.port.port_en`` changes take effect two ``aclk`` edges later.

Hazards
-------

* **Head vanishing at a flush start**: the FIFO stop hides the AR head at the ``core_clk`` edge at
  which ``flush`` rises; the split pops the head in the first cycle it is shown and offers the
  record from its own registers after that cycle, so an offered record never disappears.
* **Port reset and the core side**: the core side never sees an ``aclk``-side reset as a reset;
  the FIFO outputs it takes (valid, ready, the flush) change only at ``core_clk`` edges, so a write
  slot, a return-buffer entry or a table line is granted, held and returned only by whole
  ``core_clk`` cycles whatever the time of ``aresetn``.
* **B after the last W beat**: B is posted from the last granule of the burst, which is offered only
  after its data, including the burst's last beat, is in the SRAM.
* **Slot reuse**: a slot is freed by the port only for granules it does not insert; the slots of
  inserted granules are freed by the DFI write path after the data is read.
* **Return-buffer entry index reuse**: the table line is written at the reservation and cleared by
  the ``rob_out`` transfer; the return buffer does not reserve an index in the cycle it frees it.
* **Decode error vs. per-ID order**: see "R rebuild".
* **Exclusive read vs. write race**: see "Race freedom".
* **Write granule order**: every stage of the write path is in order, so W placement, ``wr_req`` and
  B stay in AW order; the pools order same-address writes (WRAP revisits, the granules of
  a FIXED burst longer than GB beats).

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): AXI outputs held with stable payload until ready
(B, R) and AXI master rules on the inputs (AW, W, AR valid held, payload stable); W packing never
pushes into a full FIFO; the split's record held and stable while offered, ``nbeats`` at least 1
and at most the remaining beats; slot FIFO never overflows, a descriptor only with a slot, a
granule completed only after its beats (or in a flush), WLAST on the burst's last beat; ``wd``,
``rob_alloc``, ``rd_req``, ``wr_req`` valid held with a stable payload (``wr_req`` except the
exclusive withdrawal); a slot freed only for a dropped granule; ``rob_out`` only for a valid table
line; R FIFO written only when ready; the exclusive monitor holds at most one reservation per ID
and its victim pointer in range; a firewall-denied granule is never offered on ``rd_req`` or
``wr_req``, the deciding region index is below ``CFG.fw_regions``, and the firewall events come
only from granules taken at the map outputs.

Known limitations
-----------------

* Narrow, unaligned and FIXED writes, and the two visits of a WRAP start granule, are partial
  granule writes (``full`` = 0); each becomes a read-modify-write in the transaction scheduler
  (``doc/units/txn.rst``, "Read-modify-write"), so it costs a DRAM read before its write.
* Granules of one beat (single-beat bursts, the one-beat ends of unaligned INCR bursts) run at one
  beat per core cycle, the pool's insertion rate of one granule per cycle per direction.
* A core reset alone loses the master's bursts in flight (no response).
* Firewall: a denied write granule still takes a write-data slot and the SRAM write port before
  it is dropped (the verdict is made when its data is complete); a port's denied write traffic
  therefore uses its slot quota like allowed traffic. Denied read granules are answered one at
  a time through the pending decode-error register, below the rate of allowed reads, and hold
  back later granules of their ID meanwhile.
* Firewall: a region change while a burst is split can divide the burst between the old and the
  new table (section "Region changes"); the register file's locks protect the table after boot,
  ``pprot`` of the APB access is not checked.
