Data buffers (``rtl/dbuf/``)
============================

.. contents::
   :local:

Function
--------

``elb_dbuf`` holds the data of every request inside the controller:

* the write data SRAM: one slot per write-pool entry (``CFG.wr_pool``: 32 in ``vision_main``, 8 in
  ``dashcam_lite``), each holding one granule of data, its byte strobes and a poison flag, with
  parity; a slot allocator with a per-port quota;
* one read return buffer per port (``CFG.rob_depth`` granules: 32 and 8): space reserved per
  granule before the read leaves the port, written by the read data path (or by forwarding from the
  write data SRAM), and emptied towards the port in per-ID order, with parity and a read timeout.

Submodules
~~~~~~~~~~

======================  ===========================================================================
module                  function
======================  ===========================================================================
``elb_dbuf``            unit top: connects the parts, routes fills and forwarded data to the port's
                        return buffer, the timeout time base, fault and event outputs
``elb_dbuf_wslot``      write-slot free list, per-port slot count and quota, round-robin grant
``elb_dbuf_wsram``      write data SRAM (``elb_ram_1r1w``), write arbiter over the ports, read port
                        shared by the DFI write path (priority, ``ELB_WRD_LAT``) and forwarding
``elb_dbuf_fwd``        forwarding: read of the slot, holding register, write into the return buffer
``elb_dbuf_rob``        one port's return buffer: entry table, per-ID chains, timeout, RAM
                        (``elb_ram_1r1w``), output FIFO, bypass
======================  ===========================================================================

Parameters and elaboration checks
---------------------------------

``elb_dbuf``: ``CFG`` (``elb_pkg::elb_cfg_t``) and the struct types ``wd_t``, ``wrd_req_t``,
``wrd_t``, ``rd_fill_t``, ``rob_out_t``, ``fwd_req_t`` as the top passes them. Checked at
elaboration: the configuration (``elb_pkg::elb_cfg_ok``), ``CFG.wr_pool`` and ``CFG.rob_depth`` of 2
or more, and the width of each struct type against the configuration.

RAMs
~~~~

=====================  ===================================  ===================  ===============
RAM                    word (bits)                          ``vision_main``      ``dashcam_lite``
=====================  ===================================  ===================  ===============
write data SRAM        ``{poison, strb, data}`` + 8 parity  32 x 585, macros     8 x 297, flops
return buffer, each    ``{err, data}`` + 8 parity           32 x 521, macros,    8 x 265, flops,
                                                            6 of them            2 of them
=====================  ===================================  ===================  ===============

Both are ``elb_ram_1r1w`` (one write and one read port, one-cycle read, a read and a write of the
same address in one cycle return the old word), which maps arrays above 4,096 bits to the ASAP7
macros. Parity: 8 even-parity bits per word over interleaved bit groups (bit ``n`` in group
``n mod 8``), computed by the wrapper on write and checked on read; every burst of up to 8 adjacent
flipped bits and every odd number of flips within a group is detected. 8 parity bits fit in the
unused width of the macro tiling (46-bit-wide macros) without an extra macro.

Write data
----------

Slot allocation (``elb_dbuf_wslot``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* State: a free bit and an owner port per slot; per port ``p`` the number of slots it holds,
  ``held[p]``. After reset every slot is free and every ``held[p]`` is 0.
* A port is eligible in a cycle when ``wslot_req_i[p]`` is high, ``held[p] <
  csr.port.wr_quota[p]`` and some slot is free. A round-robin arbiter over the eligible ports grants
  one port per cycle: ``wslot_gnt_o[p]`` is high in that cycle, combinational from ``wslot_req_i``
  and registered state, with ``wslot_idx_o[p]`` = the lowest-numbered free slot. The port counts
  the grant in the cycle it sees it; ``wslot_req_i[p]`` may stay high for further slots.
  ``wslot_idx_o`` is meaningful only with ``wslot_gnt_o``.
* A quota of 0 gives the port no slot (its writes wait). Lowering a quota below ``held[p]`` takes
  effect as slots are freed. Quotas above ``CFG.wr_pool`` do not limit.
* Free: a slot is freed by the safety monitor's release ``wslot_rel_valid_i`` /
  ``wslot_rel_idx_i``, once its write has left the CA parity alert window and its data has been
  fetched (a replay fetches the data again, so the DFI write path's ``wrd_req_i.free`` is not
  used; ``doc/units/safety.rst``, "Replay buffer"), and with the write-CRC retry on also the CRC
  window ``Wc`` (``doc/units/safety.rst``, "Write-CRC retry": the slot of a retained write stays
  allocated and counted in ``held[p]``, and is released by age alone, so retention delays and
  never deadlocks the allocation), deferred while a forwarding request for it
  waits (see "Forwarding"), or by its owner port with ``wslot_free_valid_i[p]`` /
  ``wslot_free_idx_i[p]``. A slot freed in cycle ``t`` can be granted from cycle ``t + 1``. In one
  cycle every port, the release and a deferred free may each free one slot. ``held[p]`` counts
  grants minus frees of slots owned by ``p``.

Write port (``elb_dbuf_wsram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``wd_valid_i[p]`` / ``wd_i[p]`` (``elb_wd_t``: ``slot``, ``poison``, ``strb``, ``data``) /
  ``wd_ready_o[p]``: a round-robin arbiter takes one granule per cycle over all ports;
  ``wd_ready_o[p]`` is combinational from ``wd_valid_i`` (high for the granted port only). The
  granule is registered and written into the SRAM in the next cycle.
* Latency: after a ``wd`` transfer in cycle ``t`` the slot's data can be read from cycle ``t + 2``.
  A port offers the write request only after the ``wd`` transfer and the request needs at least the
  arbiter and pool insertion before any read of the slot can be asked for, so this holds by
  construction; an assertion checks it.
* The slot written must be held by the writing port (asserted).

Read port: DFI write path (``elb_dbuf_wsram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``wrd_req_valid_i`` / ``wrd_req_i`` (``elb_wrd_req_t``: ``slot``, ``free``, ``addr``) has priority
  on the read port and is never refused. ``wrd_valid_o`` / ``wrd_o`` (``elb_wrd_t``: ``perr``,
  ``poison``, ``addr``, ``strb``, ``data``) follow exactly ``ELB_WRD_LAT`` = 2 cycles later: RAM
  read in the request cycle, parity check on the RAM output in the next cycle, output register.
* ``wrd_o.perr``: the word read had a parity error. ``flt_perr_o`` pulses, and the encoder writes
  the granule with the poison check pattern, so that a later read of it returns an error.
* ``wrd_o.addr`` is ``wrd_req_i.addr`` delayed; it is folded into the check bits by the encoder.
* Rate: one request per cycle.

Forwarding (``elb_dbuf_fwd``)
-----------------------------

``fwd_valid_i`` / ``fwd_i`` (``elb_fwd_req_t``: write ``slot``, ``port``, ``buf_idx``) /
``fwd_ready_o`` copies a slot's data into the return-buffer entry ``buf_idx`` of ``port`` (RAW
forwarding from the transaction scheduler; the read entry retires from the pool at the transfer).

* ``fwd_ready_o`` is high when the read port is free for it, that is when there is no write-path
  request in the cycle, or the write-path request reads the same slot (the one RAM read then
  serves both), and the forwarding stage can take a request: no forwarded read in the previous
  cycle and the holding register empty or being written into the return buffer in this cycle.
  ``fwd_ready_o`` depends combinationally on ``wrd_req_valid_i``, ``wrd_req_i.slot``, ``fwd_i.slot``
  and ``fill_valid_i`` / ``fill_i.port``.
* Pipeline: read in the transfer cycle ``t``; the word (data, parity check, poison) is registered in
  the holding register at the end of ``t + 1``; from ``t + 2`` it is written into the port's return
  buffer in the first cycle in which the read data path does not write that port's buffer. Rate:
  one forwarding every two cycles at best.
* ``err`` of the forwarded granule = the slot's poison flag or a parity error on the read
  (``flt_perr_o`` pulses for the latter).
* Hazard: the slot must still hold the write's data when it is read. The write entry holds its slot
  until the safety monitor releases it. If a forwarding request naming that slot is waiting in the
  cycle of the release and is not taken in it (the one RAM read would then serve both), the free
  is deferred until the request's transfer: the slot is not granted again, and so not
  overwritten, before the forwarding read has taken its data. The transaction scheduler must not
  raise ``fwd_valid_i`` for a slot after that slot's write has issued. Forwarding waits while the
  write path reads other slots in every cycle.

Read return buffers (``elb_dbuf_rob``, one per port)
----------------------------------------------------

Entry state
~~~~~~~~~~~

Per entry: ``valid`` (reserved, not yet freed), ``id`` (AXI ID), ``arrived`` (its data came, whether
stored or dropped), ``rel`` (released: the safety monitor's ``rd_rel`` for its DFI read, which comes
no earlier than the read's last fill, or forwarded data), ``lost`` (released with ``rd_rel_err``:
its data is lost), ``expired`` (timed out before its data came), ``issued`` (taken into the output
pipeline), ``sent`` (left through ``rob_out`` before its release), ``head`` (oldest entry of its
ID that has not been issued), ``tail`` (youngest entry of its ID, not issued), ``next`` /
``has_next`` (the entry of the same ID reserved after it), ``deadline`` and ``armed`` (timeout).
Control state is reset: after reset every entry is free.

Reservation
~~~~~~~~~~~

``rob_alloc_valid_i[p]`` / ``rob_alloc_id_i[p]`` / ``rob_alloc_ready_o[p]`` /
``rob_alloc_idx_o[p]``:

* ``rob_alloc_ready_o`` is high while some entry is free (from registered state, independent of
  ``rob_alloc_valid_i``); ``rob_alloc_idx_o`` is then the lowest-numbered free entry. One
  reservation per cycle.
* At the transfer the new entry is linked behind the entry of the same ID that has ``tail`` set (a
  compare of the ID against the entries, at most one match); it becomes ``head`` at once when there
  is no such entry, or when that entry is issued in the same cycle. An entry freed in cycle ``t``
  can be reserved from cycle ``t + 1``.
* The deadline is ``now + csr.port.rd_timeout`` (16-bit, wrapping) and the entry is ``armed`` when
  ``csr.port.rd_timeout`` is nonzero at the reservation; ``now`` is a free-running 16-bit core-cycle
  counter shared by all ports.

Data arrival (fill and forwarding)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fill_valid_i`` / ``fill_i`` (``elb_rd_fill_t``) from the ECC decoder writes entry
``fill_i.buf_idx`` of port ``fill_i.port``, at most one granule per cycle in total; forwarded data
writes a port's buffer only in cycles without a fill for it. ``err`` of the granule is
``fill_i.ue``, or for forwarded data the slot's poison flag or parity error; ``fill_i.ce`` is not
used by the return buffer. Only fills with ``fill_i.src`` = ``ELB_SRC_PORT`` enter a return buffer;
internal reads (read-modify-write, scrub) are taken by the ECC unit. The data must be for a valid entry that is not released (asserted): a
replayed read (CA parity replay) fills its entry a second time before its release, and the second
fill replaces the first. Then:

* the entry has ``expired``: the data is dropped (no RAM write, no event); the entry becomes free at
  its release if it has ``sent``, otherwise when it leaves;
* the entry is ``head``, not ``issued``, released (before or in this cycle, or forwarded data), no
  RAM read landed in the output stage this cycle (see below) and the output FIFO is not full:
  **bypass**, the granule goes straight into the output
  FIFO; when that FIFO is empty it falls through and is shown on ``rob_out_o`` in the same cycle
  (stored in the FIFO only if ``rob_out_ready_i`` does not take it), otherwise it is shown after
  the words ahead of it; the RAM is not written;
* otherwise it is written into the RAM.

``evt_rd_gran_o[p]`` pulses in the cycle a granule is stored or bypassed in port ``p``'s buffer
for the first time (dropped late data and the second fill of a replayed read are not counted).

Leaving in per-ID order
~~~~~~~~~~~~~~~~~~~~~~~

An entry is *ready* when it is ``valid``, ``head``, not ``issued``, and its data is in the RAM and
it is released, or it has ``expired``, or it is ``lost``. In each cycle a round-robin arbiter over the entry indices picks one ready entry,
when the output FIFO will have room for it (its fill level, minus the transfer of this cycle, plus
the word entering it this cycle, at most 1 of its 2 places). The picked entry is ``issued``: its RAM
word is read (not for an expired entry), and in the next cycle the word, with ``err`` = stored
``err`` or a parity error on the read, or for an expired entry ``err`` = 1 and data 0, enters the
2-entry output FIFO (fall-through: shown in that cycle when the FIFO is empty); a ``lost`` entry
is read like an expired one (``err`` = 1, data 0). At most one word
enters the FIFO per cycle: a bypass is not taken in a cycle in which a picked word enters.

When an entry is issued (picked or bypassed) its ``has_next`` successor becomes ``head`` in the next
cycle and its ``tail`` is cleared. The FIFO keeps the order in which entries are issued.

``rob_out_valid_o[p]`` / ``rob_out_o[p]`` (``elb_rob_out_t``: ``idx``, ``err``, ``data``) /
``rob_out_ready_i[p]`` is the FIFO's output (valid held with a stable payload until the transfer).
At the transfer entry ``idx`` is freed if it is released (or released in that cycle), otherwise it
is marked ``sent`` and freed at its release (which follows its late data).

Ordering rules (what a test may rely on)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Every reserved entry leaves ``rob_out`` exactly once, with its own ``idx``.
2. Entries of one ID leave in reservation order, whatever the order their data arrives in.
3. An entry leaves only after its data has arrived, or after it expired (then with ``err`` = 1 and
   data 0).
4. Entries of different IDs have no defined order between them. The implementation picks ready
   entries round-robin by entry index, and a bypassed granule goes ahead of entries picked later;
   an entry that is ready is issued within ``CFG.rob_depth`` picks.
5. ``err`` = 1 exactly for: ``fill_i.ue`` = 1; forwarded data from a poisoned slot or with a write
   SRAM parity error; a parity error on the return-buffer read; an expired entry; a lost entry.
6. ``idx`` is not reserved again before the transfer that frees it (and, for an expired entry,
   before its release).
7. A DFI read's data leaves only after its release; with CA parity off the release comes in the
   cycle of the fill, so an idle buffer still bypasses. While the safety monitor's return-buffer
   parity injection is armed (``par_inv_arm_i``) no fill bypasses: the fill is stored, so the
   injection is made on it and its pick reads the word with the parity error.

Read timeout
~~~~~~~~~~~~

In the cycle ``now`` equals the ``deadline`` of an ``armed`` entry whose data has not arrived, the
entry ``expires`` (``csr.port.rd_timeout`` cycles after its reservation) and ``flt_rd_timeout_o[p]``
pulses (one pulse per cycle even if several entries of the port expire in it). Data arriving in the
expiry cycle is in time. The expired entry leaves in its ID order with ``err`` = 1; its data, when
it comes, is dropped, and the entry is free at the read's release. A read whose data never comes
is released only when the DFI read watchdog (``DFI_TMO_RD``) declares it lost: then with
``rd_rel_err`` (``lost``), which answers it with SLVERR and frees the entry
(``doc/units/safety.rst``, "Watchdogs and handshake timeouts"); with the watchdog off it keeps the
entry. ``csr.port.rd_timeout`` changes affect reservations made after the change. Once its data
has arrived an entry no longer times out, also while ``rob_out`` is stalled.

Latency and rates
~~~~~~~~~~~~~~~~~

=========================================  =================================================
path                                       cycles
=========================================  =================================================
fill in ``t``, bypass (idle head entry)    ``rob_out_valid_o`` in ``t`` (output FIFO empty)
fill in ``t``, stored                      ready in ``t + 1``, picked ``t + 1`` at the
                                           earliest, ``rob_out_valid_o`` in ``t + 2``
forward transfer in ``t``                  written into the buffer ``t + 2`` at the
                                           earliest, ``rob_out_valid_o`` in ``t + 2``
``rob_out`` transfer in ``t``              the entry is reservable again in ``t + 1``
=========================================  =================================================

The return buffer adds no cycle to the "return buffer and R async FIFO to aclk" stage of the
isolated-read budget: a bypassed fill is on ``rob_out`` in its own cycle and written into the
port's R async FIFO at the end of it. Rates: one reservation,
one data arrival and one granule out per cycle per port; with ``rob_out_ready_i`` high a port
streams one granule per cycle by the bypass or the RAM path.

Faults and events
-----------------

=======================  ===================================================================
output                   meaning
=======================  ===================================================================
``flt_perr_o``           one-cycle pulse, registered: a parity error on a write data SRAM
                         read (write path or forwarding) or on a return-buffer read of any
                         port in the previous cycle (several in one cycle give one pulse)
``flt_rd_timeout_o[p]``  one-cycle pulse: an entry of port ``p`` expired in this cycle
``evt_rd_gran_o[p]``     one-cycle pulse: a granule was stored or bypassed in port ``p``'s buffer
=======================  ===================================================================

Timing (400 MHz, ASAP7 slow corner)
-----------------------------------

* Slot grant: a 6-port round-robin arbiter and a 32-bit find-first on the free list, in parallel,
  both from flops.
* SRAM write: the 6:1 granule multiplexer is registered before the RAM.
* Return buffer: the reservation's ID compare (8 bits x 32 entries, one level of AND-OR), the
  32-entry round-robin pick into the RAM read address, the per-entry 16-bit deadline compare
  (equality, no adder per entry; one adder per port at reservation), and the 8-group parity tree
  (66 inputs, 7 levels) on the RAM output before the output FIFO.
* Output fall-through: the ECC decoder's output register (or the forwarding holding register, or
  the RAM output) passes the bypass condition (the entry's head, issued and expired bits selected
  by ``buf_idx``, 5 levels) and the FIFO's 2:1 output multiplexer into ``rob_out``; in the port
  the entry-table line select, the beat step and the bus-word select follow into the R async
  FIFO's storage. The ECC decode itself stays behind its register, so the decode tree and this
  path are never in one cycle.
* ``rob_out_ready_i`` (combinational in the port, from ``rob_out_o``) reaches the return-buffer
  RAM read enable through the output FIFO's room check (a 2-bit compare) and the pick;
  ``fill_valid_i`` reaches ``fwd_ready_o`` through the holding register's drain condition.

Reset
-----

``rst_n`` frees every slot and return-buffer entry, clears the slot counts, the pipelines, the
output FIFOs and the time base. The RAM contents and data registers are not reset; no RAM word is
read before it has been written.

Assertions
----------

At the end of the modules: slot grants one-hot, only within the quota and of a free slot; no free
of a free slot, no two frees of one slot in a cycle, a port frees and writes only slots it holds,
slot counts never below zero; at most one deferred free, and it matches the forwarded slot; no read
of a slot before the second cycle after its write or after it was freed; ``wrd_valid_o`` exactly
``ELB_WRD_LAT`` cycles after each request and never otherwise; the ``wd``, ``fwd`` and
``rob_alloc`` inputs keep valid and payload until ready; slot, port and entry numbers in range;
return buffer: at most one tail per ID at a reservation, data only for a reserved entry without
data, one word into the output FIFO per cycle and never into a full one, one pick per cycle and not
of the bypassed entry, a head handed only to a reserved entry, an output only of an entry issued
in that cycle or earlier,
``rob_out`` valid held with a stable payload; a fill and forwarded data never write one buffer in
the same cycle.

Read-modify-write merge port
----------------------------

The ECC unit's merge pipeline (``elb_ecc_rmw``, ``doc/units/ecc.rst``) reads and rewrites a slot:

* Read: ``mrd_valid_i`` / ``mrd_slot_i`` / ``mrd_ready_o``. ``mrd_ready_o`` = no DFI write-path
  request in the cycle (``!wrd_req_valid_i``); it does not depend on ``mrd_valid_i``. The slot is
  read in the transfer cycle ``r``; ``mrd_data_valid_o`` with the word (``poison``, ``strb``,
  ``data``) and ``mrd_perr_o`` (parity error of that read) follow in ``r + 1`` from the RAM output.
  The read port's order is: DFI write path, then merge, then forwarding (``fwd_ready_o`` is low in a
  merge read cycle, unless the forwarding reads the same slot as the write path as before).
* Write: ``mwr_valid_i`` / ``mwr_slot_i`` / ``mwr_i`` (``poison``, ``strb``, ``data``), never refused:
  in that cycle the write register takes the merged word and no port granule is granted
  (``wd_ready_o`` all 0); the RAM is written in the next cycle, as for a port granule. A parity
  error on the merge read pulses ``flt_perr_o`` like the other reads.
* Hazard: the merge reads and writes a slot that its write entry holds, not eligible, until the
  merge is done, and no port writes into a slot after its write request left the port, so no other
  access touches the slot between the merge's read and write.

Internal write requester (write-back)
-------------------------------------

The write-back capture (``elb_ecc_wb``) is a slot requester beside the ports:

* ``wb_slot_req_i`` (level) / ``wb_slot_gnt_o`` / ``wb_slot_idx_o``: as a port's ``wslot_*``, with
  the quota ``csr.rmw.wb_quota``; the round-robin arbiter of the slot allocator treats the
  requester as port ``NP`` (the slot owner is ``NP``).
* ``wb_wd_valid_i`` / ``wb_wd_i`` (``elb_wd_t``) / ``wb_wd_ready_o``: one granule into the SRAM
  through the write arbiter, as port ``NP`` of the round robin.
* The slot is freed like a port's: by the safety monitor's release after the write-back's column
  command, or, for a write-back dropped in its insertion stage, by ``wb_free_valid_i`` /
  ``wb_free_idx_i`` (the transaction scheduler's ``wb_drop_o``).
