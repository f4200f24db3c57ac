Safety monitor (``rtl/safety/``)
================================

The safety functions of Elbe-DDRC: fault reporting for every fault class, CA parity error
handling with command replay, DFI handshake watchdogs and the refresh-deadline report, RAM parity
collection, error injection, and the ECC boot self-test. The detectors of data errors live in the
units that see them (ECC decoder, return buffers, write pool, port front end, init sequencer); they
send one-cycle pulses to ``elb_safety``, which owns the fault status, the fault counters, the
``fault_ce`` / ``fault_ue`` outputs and the fault part of the interrupt.

The section "Status of this revision" at the end says which parts are built and run.

.. contents::
   :local:

Submodules
----------

=======================  ===========================================================================
module                   function
=======================  ===========================================================================
``elb_safety``           unit top: recording into the replay buffer, releases, the command mux in
                         front of ``elb_dfi_if``, CA parity injection, fault sources, status
``elb_safety_flt``       fault status (W1C), saturating counters, class outputs and fault interrupt
``elb_safety_rbuf``      replay buffer: issued column, REF and MRS commands of the alert window, in
                         issue order (flops), with the "left the window" releases
``elb_safety_replay``    alert sequencer: stop, wait, precharge, replay, resume, retry limit
``elb_safety_wret``      retention FIFO of the write-CRC retry: writes and held reads until their
                         CRC window has passed, slot and read releases
``elb_safety_wdog``      DFI handshake watchdogs at the DFI pins
``elb_safety_alert``     ALERT_n pulse measurement in nCK and classification: glitch, write CRC,
                         CA parity; the qualified alert level for the sequencer, the alert counts
``elb_safety_refback``   REF hand-back: the REFs of a CA parity alert's window, per rank, handed
                         back to the refresh unit at the sequence's capture
=======================  ===========================================================================

Fault reporting
---------------

Each detector drives one bit per source into ``flt_src[c]`` of its class ``c``
(``elb_pkg::elb_fault_e``; up to ``ELB_FLT_SRC`` = 8 sources per class, for instance one bit per
port): several events of one class in one cycle count as several. The path is a fixed pipeline:

* cycle ``t``: source bits;
* ``t + 1``: input register (the sources are spread over the die);
* ``t + 2``: fault status set (``FAULT_STATUS``, W1C; a set and a clear in one cycle leave the bit
  set), counter increased by the number of source bits (``FAULT_CNT[c]``, saturating at all ones,
  cleared by ``CNT_CTRL.CLEAR``);
* ``t + 3``: ``fault_ce`` (any set status bit of a correctable class), ``fault_ue`` (any set status
  bit of an uncorrectable class; the class is ``FAULT_CLASS``: ``elb_pkg::ELB_FAULT_IS_UE`` for
  the fixed classes, and for the programmable class ``FIREWALL`` the register bit
  ``FW_CTRL.FAULT_UE``) and the fault interrupt (any set status bit with its ``IRQ_ENABLE.FAULT``
  bit);
* ``t + 4``: ``irq`` (the register block ORs the fault interrupt with its own interrupts in its
  output register).

The latency from a source bit to ``fault_ce`` / ``fault_ue`` is 3 core cycles and to ``irq`` 4
core cycles, the same for every class, within the architecture's bound of 8. The outputs are
levels: they stay high until software clears the status bits.

Each detector's own *detection bound* is the number of core cycles from a cause that a test can
see (at the DFI or AXI pins, or a register write) to the detector's source bit; the fault outputs
follow 3 cycles later (*bound + 3*) and ``irq`` 4 cycles later (the margin a test allows:
``doc/testplan.rst``, ``fault_detect``). Cycle ``t`` below is the core cycle of the cause (for a
DFI signal, the cycle it is on the DFI pins; for an AXI handshake, the first core-clock edge after
the ``aclk`` edge of the handshake).

.. list-table::
   :header-rows: 1

   * - class
     - kind
     - detector (unit): condition
     - sources
     - detection bound (core cycles, source bit from the cause)
   * - ``ECC_CE``
     - CE
     - decoder (ecc): single-bit error corrected
     - 1
     - CA parity off: ``t + 6``, ``t`` the cycle of the burst's last ``dfi_rddata_valid`` word
       (DFI read path 1 and decoder ``ELB_DEC_LAT`` = 2 to the fill at ``t + 3``, in which the
       read leaves the replay buffer; then the leave's register here, the result release and the
       report register: ECC datapath specification, "Reporting once"); CA parity on:
       ``max(t + 6, c + W + 3)``, ``c`` the read's issue cycle, ``W`` = ``ALERT_WINDOW.VALUE``, at
       least ``ceil((PHY command delay + PL + tPAR_ALERT_ON + PHY alert delay) / ratio) + 1``
       (section "Alert window"): the read leaves the buffer at ``c + W`` at the earliest. Both
       hold when no older entry waits in the replay buffer (one entry leaves per cycle, from the
       head), ``ALERT_n`` is high, no alert sequence runs and the write-CRC retention FIFO does
       not hold the head (section "Replay buffer"); otherwise the report is later by that wait
   * - ``ECC_UE``
     - UE
     - decoder (ecc): double-bit or address error, poison pattern
     - 1
     - same as ``ECC_CE``
   * - ``RAM_PARITY``
     - UE
     - RAM parity on read: write data SRAM, return buffers, replay buffer, AXI async FIFOs
       (section "RAM parity")
     - 1 per RAM kind
     - write data SRAM: one cycle before the granule's first ``dfi_wrdata`` word is on the DFI
       (the word is read 3 cycles before it); for a forward from the SRAM, 2 cycles after the
       forward's read; return buffer: ``t + 5``,
       ``t`` the cycle of the burst's last ``dfi_rddata_valid`` word, when the entry is the head
       of its AXI ID, released (CA parity off) and the port's R path has room, else 2 cycles after
       the entry's pick; replay buffer: the cycle after the entry leaves the window or is read by
       the replay; AXI async FIFO: ``t + 4`` for AW, AR and W, ``t`` the AXI handshake that
       wrote the entry, when the port's core side takes the entry at once, else 1 cycle after the
       core-side transfer; B and R: ``t + 4``, ``t`` the AXI handshake of the B or of the
       entry's final R beat (errors of one port within 3 ``aclk`` cycles count once)
   * - ``RD_TIMEOUT``
     - CE
     - return buffer (dbuf): read older than ``RD_TIMEOUT``
     - 1 per port
     - ``RD_TIMEOUT`` cycles after the granule's return-buffer reservation, which is at most 6
       cycles after the AR handshake for the first granule of a burst on a port with free
       return-buffer entries
   * - ``WR_TIMEOUT``
     - UE
     - write pool (txn): write entry older than ``WR_TIMEOUT``
     - 1
     - ``WR_TIMEOUT + 1`` cycles after the entry's pool insertion at the latest; the insertion
       comes after the granule's last W handshake and before the burst's B handshake
   * - ``CA_PAR_CE``
     - CE
     - safety: a replay after ALERT_n completed
     - 1
     - at the end of the replay: the sequence's duration (section "Replay duration") from
       ``dfi_alert_n`` falling
   * - ``CA_PAR_UE``
     - UE
     - safety: ALERT_n during the last permitted replay, ALERT_n low longer than
       ``ALERT_TIMEOUT``, ALERT_n with ``REPLAY_CTRL.EN`` = 0, or reads declared lost by the
       ``RDDATA`` watchdog
     - 1
     - once the DFI interface is idle after that event: from the event (the alert in the unit's
       input register, the timeout, the watchdog pulse), the drain of the reads and writes in
       flight, at most ``ceil((AL + CL + PL) / ratio) + phy_rdlat + 6`` cycles with the PHY
       returning data, plus the uncorrectable release of the buffer (one entry per cycle)
   * - ``DFI_TIMEOUT``
     - UE
     - safety: a DFI handshake missed its bound (section "DFI handshake watchdogs")
     - 1 per watchdog
     - per watchdog, in that section
   * - ``REF_DEADLINE``
     - UE
     - refresh unit: a device refresh interval of a rank expired while the rank's device count
       was at the postponement limit (``flt_ref_deadline_o``)
     - 1
     - ``t + 1``, ``t`` the device interval expiry at which the device count would pass ``P`` =
       ``max(1, REF_CTRL.POSTPONE)``: with ``o0`` (at most ``P``) the device count left by the last
       REF to the rank, the ``(P - o0 + 1)``-th expiry after it, expiries
       ``tREFI`` (``csr.tm.refi``) apart; so at the DFI the source comes more than
       ``(P - o0) * tREFI`` and at most ``(P - o0 + 1) * tREFI + 1`` cycles after the last REF
       to the rank
   * - ``BIST``
     - UE
     - ECC boot self-test (init): a mismatch of the expected syndrome class
     - 1
     - in the cycle the failing step is checked: ``4 * (s + 1)`` cycles after the self-test's
       start for step ``s`` (16 steps, 64 cycles in all); the init sequencer starts it in the
       cycle after the grant of the last ZQCL of init (the self-test does not touch DRAM, so it
       does not wait for tZQinit)
   * - ``DECERR``
     - CE
     - port: AXI address beyond the capacity
     - 1 per port
     - at the address map stage: for a read at most 7 cycles after the AR handshake; for a
       write at most 7 cycles after the last W handshake of the first granule with the decode
       error (a write granule reaches the map once its data is complete); on an otherwise idle
       port
   * - ``INIT``
     - UE
     - init: a maintenance grant or a training wait missing within ``INIT_TIMEOUT``, or a
       training fault (a lane, an alert beyond the repeats; ``doc/units/init.rst``); a late
       ``dfi_init_complete`` is ``DFI_TIMEOUT`` (``INIT`` watchdog), not this class
     - 1
     - ``INIT_TIMEOUT`` cycles after entering the wait (the first request of a state, or the
       previous grant), plus 2
   * - ``FIREWALL``
     - CE at reset, programmable (``FW_CTRL.FAULT_UE``)
     - port: a granule denied by the address firewall (``doc/units/port.rst``, "Firewall"),
       read or write; a port's read and write denials in one cycle are one event
     - 1 per port
     - in the cycle the denied granule is taken at the address map output, as for ``DECERR``:
       for a read at most 7 cycles after the AR handshake, for a write at most 7 cycles after the
       last W handshake of the denied granule, on an otherwise idle port
   * - ``WRITE_CRC``
     - UE at reset, programmable (section "Write-CRC retry")
     - safety: retention off, an ALERT_n pulse classified as write CRC (section "ALERT_n
       classification"): its width in nCK from ``ALERT_CLS.GLITCH_MIN`` to
       ``ALERT_CLS.CRC_MAX``; retention on, a retry sequence that saw a write-CRC pulse ended
       (correctable) or passed ``CRC_CTRL.RETRY_MAX`` (uncorrectable)
     - 2 (two CRC pulses can end in one core cycle); 1 with retention on
     - retention off: ``t + 2``, ``t`` the core cycle in which ``dfi_alert_n`` is high again on
       the first phase after the pulse (input register, classification register); retention on:
       section "Write-CRC retry", "Detection bounds"

Classes 14 and 15 have no source.

Programmable class. ``elb_safety_flt`` takes the kind of each class from ``IS_UE`` except for the
classes in its parameter ``PROG_CLS`` (``elb_pkg::ELB_FAULT_PROG``: ``FIREWALL`` only), whose kind
comes from its input ``prog_ue_i`` (``elb_safety`` input ``fw_fault_ue_i``, the register block's
``fw_o.fault_ue``). The kind is applied at the output register, so a class's status bit that is
already set moves from ``fault_ce`` to ``fault_ue`` (or back) in the cycle after the kind changes;
the latency from a source bit stays 3 cycles. The parameter's default is no programmable class.

CA parity and replay
--------------------

The DFI interface drives ``dfi_parity_in`` (even parity over ACT_n, RAS_n, CAS_n, WE_n, BG, BA and
A17..A0 of the phase) on every command when ``DFI_CTRL.PARITY_EN``; software programs the parity
latency in MR5 and ``T_PL``. A DDR4 device that sees a parity error ignores that command and every
command after it until ALERT_n rises again, pulls ALERT_n low ``PL + tPAR_ALERT_ON`` after the
errant command for ``tPAR_ALERT_PW``, and precharges all its banks.

Alert window
~~~~~~~~~~~~

``ALERT_WINDOW.VALUE`` (core cycles, ``W``) is the longest distance from a command's issue cycle
(``row_issue`` / ``col_issue``, the cycle it is on the DFI pins) to the core cycle in which
``elb_safety`` sees ``dfi_alert_n`` low for it. Software sets
``W >= ceil((PHY command delay + PL + tPAR_ALERT_ON + PHY alert delay) / ratio) + 1``, where the
``+ 1`` is the unit's input register on ``dfi_alert_n`` (the phases are ORed: low on any phase is an
alert). Reset value 12.

Replay buffer
~~~~~~~~~~~~~

``elb_safety_rbuf`` records, in issue order, every issued column command (RD, RDA, WR, WRA with its
request: bank address, row, column, port, buffer index) and every issued REF and MRS (``cs``,
``bg``, ``ba``, ``a``) other than the sequence's own MR5 writes; a REF entry is not replayed (the
refresh unit issues the refresh again, section "Refresh hand-back"). ACT, PRE, PREA, ZQ and power
commands are not recorded: the replay
rebuilds the ACTs from the column commands' rows, and the device precharges all banks itself. Up to
two commands enter per cycle (the row-slot command first: its phase is earlier).

An entry *leaves the window* when its age (core cycles since its issue) is at least ``W``; a write
also waits until the DFI write path has fetched its data from the write data SRAM (the fetch
requests ``wrd_req`` come in write issue order, and the buffer counts them), and a read until its
burst's fill, 3 cycles after its last ``dfi_rddata_valid`` word (the bursts the DFI read path
completes, ``rd_pop``, come in read issue order and are counted ``1 + ELB_DEC_LAT`` cycles late).
So a release always follows the last use of the slot or the last fill of the return-buffer
entry. One entry leaves per cycle, from the head. Leaving produces a release:

* write: ``wslot_rel`` (slot index) to ``elb_dbuf``, which frees the write data slot then (the DFI
  write path no longer frees it: ``wrd_req.free`` is ignored by ``elb_dbuf``);
* read: ``rd_rel`` (port, return-buffer index, ``err``) to ``elb_dbuf``: the return buffer
  delivers the entry's data only once it has both its data and its release; a second fill before
  the release replaces the first; ``err`` = 1 marks the data lost (the granule answers SLVERR).
  Forwarded data (from the write data SRAM, no DFI command) counts as released with its fill. A
  timed-out entry answers SLVERR at once and is freed once it is released;
* read-modify-write read (source ``ELB_SRC_RMW``): no ``rd_rel``; released with ``err``,
  ``rmw_lost`` (its write's slot, registered: one cycle later) to the ECC merge, which has the
  write request the read again unless a fill of it was already taken (``doc/units/ecc.rst``,
  "Arming");
* REF, MRS: nothing.

Depth and bound: ``CFG.replay_depth`` entries (32 in ``vision_main``, 16 in ``dashcam_lite``; a
power of two). Without CA parity (``DFI_CTRL.PARITY_EN`` = 0) no alert can come and ``W`` counts as
0: entries leave as soon as their data is fetched or filled. With CA parity, a read's data is
delivered at the earliest ``W`` cycles after its issue, which adds ``W - L`` cycles to the read
latency when ``W`` exceeds ``L``. A read's release comes in the cycle of its fill at the earliest
(the burst completes in the DFI read path in ``t`` and fills its return-buffer entry at
``t + 1 + ELB_DEC_LAT``), so an idle return buffer still passes the fill straight on. At one column
command per core cycle (``vision_main``, tCCD_S) and REF or MRS at most one per two cycles, an entry
stays ``max(W, L)`` cycles (``L``: issue to the read burst at the decoder, about 9 cycles with
the model's defaults), so the buffer holds about ``1.5 max(W, L)`` entries. When the occupancy reaches
``replay_depth - 4`` (registered) the unit raises ``maint_stop[ELB_MAINT_SAFETY]`` on every rank until it falls
below again: the command scheduler then stops granting within one cycle (one more command may
issue), so the buffer never overflows (assertion). With ``max(W, L)`` up to 16 (``vision_main``) or 20
(``dashcam_lite``, one column command per two cycles) this stop does not act under traffic; a larger
window costs throughput, never correctness.

Replay sequence
~~~~~~~~~~~~~~~

On a *qualified* alert (section "ALERT_n classification": a low pulse on ``dfi_alert_n`` that
has lasted ``ALERT_CLS.GLITCH_MIN`` nCK; with the reset value 1 every low phase qualifies at
once), seen by the sequencer in cycle ``a`` (the cycle after the first low phase is on the DFI
pins, or later by the qualification time):

1. **Stop.** ``maint_stop[ELB_MAINT_SAFETY]`` is high on every rank from cycle ``a + 1`` (a
   registered output); the command scheduler grants no ACT or column command from ``a + 1``
   (a bank-machine PRE stays allowed until the PREA of step 3). The buffer stops releasing; it keeps
   recording what still issues. From ``a`` on, read bursts whose command is in the buffer are
   discarded by the DFI read path (below). ``REPLAY_STATUS.ACTIVE`` is high.
2. **Wait** until ``dfi_alert_n`` is high on every phase, the DFI interface is idle (no read in
   flight, no write data pending), no DFI update handshake runs (section "DFI updates") and
   every rank is out of power-down and self-refresh. A device with CKE low takes no command but
   the exit (DDR4 standard), so a rank in a low-power state at the alert would never take the
   PREA of step 3: from ``a + 1`` to the resume ``pwr_wake_o`` makes the power-state manager
   wake every rank in power-down or self-refresh and start no entry
   (``doc/units/power.rst``, "Per-rank states"). During this wait, and only then, the power
   unit's requests are shown to the command scheduler (its PDX and SRX, and a PREA, PDE or SRE
   it held from before the alert, which the wake then undoes); the wait ends only when
   ``pwr_awake_i`` reports every rank active with no power command requested and no power
   command was granted in the last two cycles, so each has issued before step 3 and none
   follows. The command scheduler keeps tCKE, tXP and tXS before the PREA.
   ALERT_n low for more than ``ALERT_TIMEOUT.VALUE`` cycles is ``CA_PAR_UE`` (step 7).
3. **Precharge.** PREA to every populated rank through the maintenance port ``ELB_MAINT_SAFETY``
   (the command scheduler enforces tRAS, tRTP and write recovery of the banks it knows open, and
   the bank machines and the transaction scheduler see the PREA: all banks closed). Then wait
   ``tm.rp + 3`` cycles from the grant (the issue cycle and the scheduler's two-cycle gap after a
   maintenance command included). The sequence *drives* from the cycle its PREA is on
   ``row_issue`` (during training: its first MR5 write) to the resume: a bank-machine PRE picked
   before the PREA's grant is on the pins before the PREA, and none follows (the bank machines
   see every bank closed, and the command scheduler grants no bank command to the PREA's ranks in
   the two cycles after its grant), so no bank-machine command issues while it drives. While
   ``train_i`` is high (the init unit trains; sampled when
   the sequence enters this step) no PREA is sent and the sequence goes on with step 4: no bank
   is open during training, the device closes its pages itself at a parity error, and a device in
   write-leveling mode accepts only MRS (section "Alert during training").
4. **Clear the device's parity error status.** MRS of MR5 with its programmed value
   (``MR[r][5]``, which has A4 = 0), one populated rank after the other through the maintenance
   port, so that a device in non-persistent parity mode checks parity again; ``tm.mod + 3`` cycles
   from each grant.
5. **Replay** the buffer from head to tail, in original order, through ``elb_safety_mux`` (the
   replayed commands bypass the command scheduler). Each entry is one step:

   * column command: ACT of its bank and row; ``tm.rcd + 1`` cycles later the column command with
     auto-precharge (RD and RDA become RDA, WR and WRA become WRA); the next step's command comes
     ``gap_col + 2`` cycles after the column command;
   * REF: nothing is sent (the refresh unit issues the refresh again where its device may have
     ignored it, section "Refresh hand-back"); the next step's command comes 2 cycles later than
     it would without the entry;
   * MRS: as recorded; the next step's command ``tm.mod + tm.mrd + 2`` cycles later.

   ``gap_col = max(rda_act, wra_act, rc, faw, rtw, wtr_l, ccd_l, rd_rd_rank, wr_wr_rank,
   rd_wr_rank, wr_rd_rank)`` (``csr.tm`` fields, registered). Spacing rule against each DDR4
   constraint: tRCD by the ACT-to-column distance; tRAS, tRTP, write recovery and tRP by the
   auto-precharge and ``rda_act`` / ``wra_act``; tRC, tRRD and tFAW because consecutive ACTs are
   at least ``max(rc, faw)`` apart; tCCD, tWTR, read-to-write and rank turnarounds by ``gap_col``
   between column commands; tMRD / tMOD after MRS by its own gap. Every bank is closed after each
   step. The DFI interface places
   rddata_en, write data and ODT of the replayed commands as for any other; the write data are
   fetched again from their still-allocated slots.
6. **Resume.** After the last step's gap, ``W + 3`` more cycles and an idle DFI interface (the
   replayed reads and writes have completed), every entry of the buffer is released (one per
   cycle), ``CA_PAR_CE`` pulses if a pulse of the sequence was classified as CA parity (a
   sequence of write-CRC pulses only reports ``WRITE_CRC``, at each pulse's end), the stop falls
   and normal scheduling resumes. The DRAM has all banks closed; the bank machines have
   all banks closed since the PREA of step 3; every constraint of the replayed commands has
   expired, so the command scheduler needs no knowledge of them.
7. **Retry and limit.** An alert during steps 3 to 6 restarts the sequence at step 1 (the buffer
   keeps its entries; the commands replayed so far are ignored or repeated by the device, which is
   harmless as the steps repeat in order); a PREA or MRS request already raised is held until its
   grant first (valid/ready). When an alert comes after ``REPLAY_CTRL.RETRY_MAX`` restarts (reset
   3: at most four replays), or on the ALERT_n timeout, then, once the DFI interface is idle,
   ``CA_PAR_UE`` pulses, every read of the buffer is released with ``err`` (a port read answers
   SLVERR; a read-modify-write read with no fill taken is requested again by its write and
   issues after the new init, section "Replay buffer"), every write slot is released
   (the writes' B was posted; their data is lost, which the fault reports), and issue stays stopped
   on every rank (``safety_stop`` high) until software starts the init sequence again
   (``INIT_CTRL.START``), which ends the stop; the start closes the banks left open by a PREA
   before RESET_n falls, and the requests queued at the stop issue after the new init
   (``doc/units/init.rst``, "Second start"). While stopped, no refresh, ZQ or power command is
   issued; the DRAM contents are lost at the recovery start. ``safety_stop`` also makes the
   power-state manager deny a quiesce request.

``REPLAY_CTRL.EN`` = 0 (reset 1) turns the replay off: an alert then goes straight to the
uncorrectable handling of step 7.

Refresh hand-back
~~~~~~~~~~~~~~~~~

A device that sees a CA parity error ignores the errant command and every command after it until
ALERT_n rises; a REF among them is not done, yet the refresh unit counted it at its grant. The
replay does not send REFs (step 5); ``elb_safety_refback`` hands them back to the refresh unit
instead, per rank (``ref_back_o[r]``, one pulse per REF; the refresh unit owes the refresh again,
``doc/units/refresh.rst``, "Refresh per rank"), so the rank's urgency and ``REF_STATUS`` see it and
the refresh window below issues it when it is at the postponement limit. Per rank, for every REF
recorded in the replay buffer (its issue cycle ``t``):

* The REF is *done* when the qualified alert (section "ALERT_n classification") is not high from
  ``t`` to ``t + W + 2``: ALERT_n of an errant command is in the input register at the latest
  ``W`` cycles after that command's issue (section "Alert window"), and the qualified alert
  follows at most one cycle later (one more cycle is margin), so the errant command, if any,
  came after the REF. Every
  qualified alert runs a sequence, so a kept REF always meets a capture or a release.
* Otherwise the REF is *kept*: it met the error, or came after the errant command within the
  window, or issued while ALERT_n was low (those cases are not told apart, and a kept REF may
  have been executed: below).
* *Capture*: in the cycle the hold (step 2) ends and the replay starts (the list's length is
  taken), the kept REFs of each rank are handed back, from the next cycle, if a pulse classified
  as CA parity came since the last capture (section "ALERT_n classification"; a write-CRC pulse
  makes no device ignore a command, so its kept REFs are dropped). Each restart captures again:
  it hands back the REFs kept since the last capture, those of its own alert (a REF issued in a
  refresh window and hit by the restart's alert among them). A REF kept in the capture cycle
  itself goes to the next capture.
* The release at the resume or in the uncorrectable path (step 7) drops what is kept; the
  uncorrectable stop issues no refresh, and the start of init that ends it starts the refresh
  count anew. A rank in self-refresh keeps nothing (the device refreshes itself).

So every REF that a device may have ignored is owed again, on first sequences and on restarts,
and the refresh unit's count never lags the device's for it past the sequence's capture. Two REFs
to one rank lie tRFC apart, as a rule more than ``W + 2`` cycles; should a second come while the
first is within its ``W + 2`` cycles, the first is kept (handed back once too often, never
missed). A handed-back REF that its device did execute (on a rank whose device saw no parity
error, ALERT_n being shared by the ranks, or issued before the errant command within ``W``) is
issued once more than needed: that rank is then one refresh further ahead than the refresh unit
counts, which the unit allows for by counting every hand-back as uncertain
(``doc/units/refresh.rst``, "Refresh per rank").

Refresh window
~~~~~~~~~~~~~~

A sequence with restarts can last longer than the margin of an urgent refresh (one refresh
interval, ``doc/units/refresh.rst``, "Interval start and stagger"). So before each MR5 write of step 4 and
each replay step of step 5 (the PREA's tRP, or the previous step's gap, has elapsed: every bank
is closed and no replayed command's time is still running), while a populated rank not in
self-refresh has its refresh at the postponement limit (``REF_STATUS`` deadline flag, after
init), or while the PHY requests an update (``dfi_phyupd_req``, after init), the sequencer waits
in ``ST_RFW`` and the unit shows the command scheduler the refresh unit's requests (its PREA, REF
or ZQCS), one at a time; every other source stays held. The refresh unit chooses an urgent
refresh before ZQCS and other maintenance, but finishes an operation it had already requested
(its PREA, REF or ZQCS is held until granted); its urgency includes the refreshes handed back at
the capture (section "Refresh hand-back"), which comes before the sequence's PREA, so the window
before the first MR5 write already serves a REF at the limit that the device ignored. The DFI
update handshakes are not held off in the window (section "DFI updates"): the refresh unit serves
a PHY update there, before an urgent refresh, and a controller-update window it had begun. The
window closes when neither is wanted and no request shown is pending. The wait that follows
covers each one's time as for any foreign command (section "Contracts with other units"). A REF
issued there is recorded in the replay buffer, so a restart whose alert comes within ``W + 2``
cycles of it hands it back again; the window opens only while the buffer has room for one more
entry.

Bound. An urgent refresh, and a PHY update request, wait for the sequence at most the longest
of: the hold and the PREA (``tPAR_ALERT_PW`` + 2 + ``D`` + ``2 + tm.rp + 3``), one MR5 write
(``2 + tm.mod + 3``), one replay step (``tm.rcd + 1 + gap_col + 2``; ``tm.mod + tm.mrd + 2`` for an
MRS, 2 for a REF entry) and the resume (``W + 3 + D + n``); then its own PREA's ``tm.rp`` if the
refresh unit sends one. Restarts do not add to it: each restart opens the window again after its
PREA. A REF that its device ignores is issued again at most ``W + 1`` cycles (its alert) plus that
bound after its issue, as the capture that hands it back ends the hold term; with restarts that
ignore it again, ``W + 1`` plus the bound once for each alert that hits it, at most
``RETRY_MAX + 1`` times in a sequence (an alert past the limit is uncorrectable, step 7). So an
urgent refresh reaches the device at most ``k * (W + 1 + B)`` after its first issue, ``B`` that
bound and ``k`` the alerts that hit its REF (1 with no restart on it). Software keeps ``B`` plus
the refresh unit's own bound from its ``STOP`` (``doc/units/refresh.rst``, "Operation
sequencer") and the urgent operations of the lower ranks before it (the ranks' device
intervals end together) below one refresh interval, and ``k * (W + 1 + B)`` plus that bound below one
interval for the ``k`` it allows (the restarts it expects on a re-issued REF). During an
uncorrectable stop no window opens (step 7). For a PHY update the refresh unit's settle time
(``UPD_SETTLE``, ``doc/units/refresh.rst``, "DFI controller-update windows") comes on top;
``PHYUPD_RESP`` covers that bound. With the buffer full to its last entry the window does not open
and a PHY update waits for the resume.

DFI updates
~~~~~~~~~~~

While an update is requested by the controller (``dfi_ctrlupd_req``) or acknowledged
(``dfi_ctrlupd_ack``, ``dfi_phyupd_ack``) the DFI command interface stays idle (DDR PHY Interface
specification, "Update interface": the request says the interface is idle, and while the
acknowledge is high only commands of the update may be sent). The refresh unit's updater keeps
that rule for the command scheduler by its stop, but the sequence's commands bypass the stop:
its PREA and MRS go through the maintenance port and the replayed commands through the mux.
So the sequence and the update handshakes exclude each other:

* Hold off. From the stop (cycle ``a + 1``) to the resume, outside the refresh window and the
  uncorrectable stop, ``upd_hold_o`` is high (a decode of the sequencer's state) and the DFI
  interface shows the refresh unit not idle (``upd_idle_o`` low, ``doc/units/dfi.rst``): the
  updater's settle time restarts and it raises neither ``dfi_ctrlupd_req`` nor
  ``dfi_phyupd_ack``. A handshake the updater begins can therefore show on the pins at the latest
  in the first cycle of the hold.
* Wait. A handshake that runs (``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack`` or ``dfi_phyupd_ack``
  high at the pins) keeps the sequence in step 2 before its PREA (or first MR5 write), and in its
  wait before each MR5 write and replay step, until it ends; the hold is on in those states from
  their first cycle, so nothing new begins meanwhile. The replay steps themselves (ACT, column
  command, gap) run under the hold without a check: no handshake can begin there.
* Windows. In the refresh window the hold is off, so a PHY update request is acknowledged at the
  sequence's next window: before the first MR5 write or the next replay step. A
  controller-update window owed during a sequence begins in a window opened for another reason
  or after the resume; the interval is the controller's own and a delay by one sequence is
  allowed for it (the watchdog's bound ``CTRLUPD_TIME.MAX`` is on the handshake, not on the
  interval).
* An update running when the alert arrives costs the sequence its length (bounded by
  ``CTRLUPD_TIME.MAX`` or the PHY's ``PHYUPD_MAX[type]``), added to the detection bounds of
  ``CA_PAR_CE`` and ``WRITE_CRC`` and to the hold term of the refresh window's bound; the stop is
  in force meanwhile (the updater's and this unit's). The uncorrectable path (step 7) does not wait for it: no command issues there.

The unit asserts that no command of the sequence (its own maintenance command on ``row_issue_i``,
a replayed row or column command) is on the pins while a handshake runs
(``a_no_cmd_in_update``).

Replay duration
~~~~~~~~~~~~~~~

The detection bound of ``CA_PAR_CE`` is the duration of one sequence without a restart, from
``dfi_alert_n`` falling at the DFI to the ``CA_PAR_CE`` source bit, for ``n`` replayed entries
(``REPLAY_STATUS.LAST_LEN``), every term in core cycles (``csr.tm`` values, ``ratio`` the DFI
ratio, a maintenance grant counted with 2 cycles):

* ALERT_n low for tPAR_ALERT_PW, plus 2 (input register, stop), then the drain of the DFI
  interface ``D = ceil((AL + CL + PL) / ratio) + phy_rdlat + 4``;
* ranks in power-down at the alert: per rank, one at a time, up to ``tm.cke`` from its entry,
  2 cycles to the exit request and 2 for its grant, then ``tm.xp`` before the PREA (a rank in
  self-refresh: tCKESR, the DFI low-power exit, ``PWR_TIMING.CKSRX`` and ``tm.xs`` instead);
* PREA: ``2 + tm.rp + 3``; MR5 writes: ``2 + tm.mod + 3`` per populated rank;
* per entry: ``tm.rcd + 1 + gap_col + 2`` (a column entry; a REF entry takes 2, an MRS entry
  ``tm.mod + tm.mrd + 2``, which a bound over column entries covers only when ``gap_col`` is not
  smaller);
* resume: ``W + 3 + D``, then one release per entry (``n``);
* one foreign maintenance command (section "Contracts with other units"): a request of another
  source shown to the command scheduler before the alert may still be granted during the
  sequence, and the source's later requests are held until the resume, so at most one comes in.
  It lengthens the sequence by at most ``3 + tf + tm.rp + tm.mod + 6``, ``tf`` its own time:
  ``tm.rfc`` for REF, ``tm.zqcs`` for ZQCS, ``tm.rp`` for PRE or PREA, ``tm.mod`` for MRS (the 3
  are its grant-to-issue distance of 2 and the cycle it is seen in). A bound that holds whatever
  the refresh unit does takes ``tf = max(tm.rfc, tm.zqcs)``;
* each refresh window (section "Refresh window") the same for each command granted in it.

``fault_ce`` follows the source bit 3 cycles later.

Read data inside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PHY returns one burst for each read's rddata_en; for a read that the device ignored it is
garbage, which the ECC decoder would report as uncorrectable. Data of the errant command, and of every later command, reaches the DFI after the alert
(RL = AL + CL + PL exceeds PL + tPAR_ALERT_ON because CL exceeds 6 ns), so at least 3 core cycles
after the unit has seen the alert. From the alert until step 3, ``elb_safety`` gives the DFI read
path ``rd_discard`` = the number of reads of the buffer whose burst has not completed (the buffer
records every issued read, so these are the youngest reads in flight); the read path discards
(does not pass to the decoder) a completed burst whose in-flight FIFO count (head included) is at
most ``rd_discard``. After an alert during a replay every read in flight is a replayed one and
``rd_discard`` is the maximum (all are discarded). A read of the buffer whose data arrived before the alert was written into its return
buffer entry and held there (no release yet); the replayed read writes the entry again and its data
is the one delivered.

Contracts with other units
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Command scheduler and the other maintenance sources: the replayed commands bypass the
  scheduler, so no command of another source may come between them. ``elb_safety`` sits on the
  maintenance request lines (``maint_src_valid_i`` in, ``maint_sched_valid_o`` to the scheduler):
  while its sequence runs (from the cycle after the alert to the resume) it shows the scheduler no
  new request of another source (the source waits, as for any request not yet granted), except
  the refresh unit's in a refresh window (section "Refresh window") and the power unit's in the
  wait of step 2; a request already shown
  before stays shown until its grant (valid/ready). Such a request is pending from
  its showing until its command is on ``row_issue_i``, two cycles after its grant (command
  scheduler specification, "Timing model"); the replay (step 5) starts only when none is pending.
  A foreign REF, ZQCS, ZQCL, MRS or PRE issued meanwhile extends the wait by its time (tRFC,
  tZQCS, tZQoper, tMOD, tRP, plus tRP + tMOD + 6 cycles of margin); a power-down or
  self-refresh entry or exit is allowed in the wait of step 2 (the power unit's requests are
  shown there) and ends in the uncorrectable path after it; a foreign ACT always does.
  A maintenance command on
  ``row_issue_i`` is this unit's own (its PREA or MRS of steps 3 and 4, which extends nothing)
  exactly when this unit's grant came two cycles before; every other one is foreign.
  The safety unit asserts that no bank-machine command issues while it drives the mux
  (``a_no_issue_in_replay``), that no scheduler command meets a replayed one
  (``a_no_mux_clash``) and that the power unit requests nothing from its PREA to the drain
  (``a_pwr_quiet_in_replay``).
* PHY and its model (``dv/models/elb_tb_mem.sv``): ALERT_n low on the phases of the pulse; every
  command from the errant one until ALERT_n rises ignored; one burst returned for every
  rddata_en, garbage for an ignored read. A device in non-persistent parity mode checks parity
  again only after the MR5 write of step 4; a test that wants an alert during a replay sets MR5
  A9 (persistent mode) in ``MR[r][5]``. The parity latency of a test belongs in the model's
  timing set as well as in ``T_PL`` and MR5 (the model compares MR5 with its timing set).
* The controller's own CA parity injection makes the model flag the inverted commands
  (rule ``ca_parity``): a test of it expects those flags.
* After the uncorrectable stop, requests still queued in the pools (not yet issued) wait until
  software re-initializes and issue after the new init; only the commands of the replay buffer
  are answered at the stop (port reads SLVERR; a read-modify-write read, which has no
  return-buffer entry, is requested again by its write unless a fill of it was taken).
* Refresh unit: ``flt_ref_deadline_o`` one-cycle pulse when a rank passes its deadline (source
  bit 0 of ``REF_DEADLINE``, set in the top level); ``ref_back_o[r]`` to its ``ref_back_i[r]``:
  one pulse per REF handed back (section "Refresh hand-back"), which the refresh unit owes again
  and takes off its REF window count and ``REF_CNT``.
* Power unit: ``safety_stop`` is a level; a quiesce request is denied while it is high.

ALERT_n classification
----------------------

ALERT_n is one open-drain pin shared by every device and rank. A DDR4 device pulls it low for
tPAR_ALERT_PW after a CA parity error (48 to 96 nCK at DDR4-1600, up to 160 at DDR4-3200: tens to
hundreds of nCK) and for tCRC_ALERT_PW after a write CRC mismatch (6 to 10 nCK, starting 3 to
13 ns after the burst, tCRC_ALERT). ``elb_safety_alert`` measures every low pulse in nCK (DFI
phases) and classifies it by its width ``w`` against two fields of ``ALERT_CLS``:

* ``w < GLITCH_MIN``: *glitch*. Counted in ``ALERT_STATUS.GLITCH`` and otherwise ignored: no
  stop, no read discard, no fault.
* ``GLITCH_MIN <= w <= CRC_MAX``: *write CRC*. Counted in ``ALERT_CNT.CRC``; the source bit of
  fault class ``WRITE_CRC`` (uncorrectable) pulses at the pulse's end.
* ``w > CRC_MAX``: *CA parity*. Counted in ``ALERT_CNT.PARITY``; decided in the cycle the low
  count first exceeds ``CRC_MAX`` (while ALERT_n is still low); it marks the running sequence so
  that its end reports ``CA_PAR_CE``.

Reset values: ``GLITCH_MIN`` = 1 (nothing is a glitch), ``CRC_MAX`` = 24 nCK (above the 10 nCK
of the longest CRC pulse, below the 48 nCK of the shortest parity pulse). Software keeps
``GLITCH_MIN`` at or below ``R + 1`` (5 in vision_main, 3 in dashcam_lite) and below 6.

Measurement. ``dfi_alert_n`` is registered per phase; each core cycle the unit sees ``R`` phases.
A low run that continues from the previous cycle is extended by the leading low phases; a high
phase ends the run (``w`` = its count), the trailing low phases start a new run, and low phases
between two high phases of one cycle form one pulse of their own (at most ``R - 2`` nCK: at most
one such pulse per cycle at ``R`` <= 4). So up to two pulses end in one cycle, and each is
classified. The count saturates at 255 nCK. ``ALERT_STATUS.LAST_WIDTH`` and ``LAST_CLASS`` hold
the width and class (1 glitch, 2 write CRC, 3 CA parity; 0 none since reset) of the last pulse
that ended; a pulse still low past ``CRC_MAX`` is counted as parity once, when it is decided.

Qualified alert. The sequencer of "Replay sequence" sees ``alert`` high from the cycle in which the
current pulse's low count reaches ``GLITCH_MIN`` (or a pulse ends with ``w >= GLITCH_MIN``) until
the pulse ends; glitches never raise it. With ``GLITCH_MIN`` = 1 this is exactly "ALERT_n low on a
phase" in the input register, as before the classification existed. With a larger value the stop
and the read discard start at most one cycle later (``GLITCH_MIN <= R + 1``), which the 3-cycle
margin of "Read data inside the window" covers; the window ``W`` is unchanged because the buffer's
releases are held from the first low phase (raw ALERT_n in the input register), not from the
qualification.

Every qualified pulse runs the sequence. With retention off (section "Write-CRC retry"): a
write-CRC pulse cannot be told from a parity pulse
until it ends (6 to 10 nCK), by which time the stop has acted and reads in flight may have been
discarded; the sequence's replay re-delivers those reads. So a write-CRC pulse stops issue,
precharges, writes MR5 and replays the window (reads and writes) like a parity pulse, but ends
without ``CA_PAR_CE``; the replay re-issues a suspect write only if it is still in the window,
which the controller does not guarantee (the window is sized for CA parity: ``W`` covers
``WL + 5 + tCRC_ALERT`` only if software programs it so), hence ``WRITE_CRC`` is uncorrectable.
Issue resumes after the sequence; the CRC fault does not stop the channel. With retention on the
retry of section "Write-CRC retry" re-issues every write of the CRC window and ``WRITE_CRC`` is
correctable.

Overlap with a parity pulse, retention off (the replay covers both):

* A CRC pulse that overlaps a parity pulse merges with it on the wire: one long low pulse,
  classified as CA parity. The replay of the window re-issues the writes of the window, suspect
  ones included when the window covers them. Only ``CA_PAR_CE`` is reported: the CRC part is not
  visible on a shared pin.
* A CRC pulse right after a parity pulse (ALERT_n high for at least one phase between them) is its
  own pulse: ``WRITE_CRC`` is reported at its end and ``CA_PAR_CE`` at the end of the sequence.
  If it comes during steps 3 to 6 of the sequence it restarts the replay like any qualified alert
  and counts as a restart against ``RETRY_MAX``.
* ``ALERT_TIMEOUT`` and ``REPLAY_CTRL.EN`` = 0 act on qualified pulses as before.

Write-CRC retry
---------------

With write CRC on, the retry makes a write-CRC error correctable: every issued write is retained,
with its write-data slot, for a programmable window after its issue; on a write-CRC pulse the
alert sequence re-issues every retained write in its original order and clears the device's CRC
error status; a read issued after a retained write to its granule delivers its data only once
that write is out of the window. The retry is on (*retention on*) while ``DFI_CTRL.WR_CRC_EN``,
``CRC_CTRL.RETRY_EN`` (reset 0) and ``REPLAY_CTRL.EN`` are all set; otherwise nothing of this
section acts and the unit behaves as the sections above state, cycle for cycle (a write-CRC pulse
then reports ``WRITE_CRC`` as uncorrectable at its end).

CRC window
~~~~~~~~~~

``CRC_WINDOW.VALUE`` (core cycles, ``Wc``; not shadowed, software changes it only with retention
off) is the longest distance from a write's issue cycle (``col_issue``, the cycle it is on the DFI
pins) to the core cycle in which the unit sees the first low phase of the CRC pulse that the
write's burst can cause, in its ALERT_n input register. Software sets

``Wc >= ceil((cmd_delay + AL + CWL + PL + 5 + tCRC_ALERT_max + (R - 1)) / R) + alert_delay + 2``

in core cycles, ``R`` the DFI ratio: the PHY's command path (``cmd_delay`` nCK), the write
latency, the 10-UI burst (5 nCK), tCRC_ALERT at its maximum of 13 ns in nCK, rounded up, the
largest write slip (``R - 1`` nCK, section "Write bursts with CRC" of the command scheduler
specification), the PHY's ALERT_n path (``alert_delay`` core cycles), the DFI output register
and this unit's input register. Reset value 24, from the shipped configurations at their most
demanding programming (PL = 8, AL = 0, ``cmd_delay`` up to 4 nCK, ``alert_delay`` 1 cycle):
vision_main, DDR4-3200, CWL 16, tCRC_ALERT 21 nCK: ``ceil((4 + 16 + 8 + 5 + 21 + 3) / 4) + 3 =
18``; dashcam_lite, DDR4-1600, CWL 9, tCRC_ALERT 11 nCK: ``ceil((4 + 9 + 8 + 5 + 11 + 1) / 2) + 3
= 22``; rounded up to 24 for margin. With the testbench's defaults (``cmd_delay`` 0, PL 0) the
bound is 14 (vision_main) and 16 (dashcam_lite).

Retention
~~~~~~~~~

``elb_safety_wret``, the *retention FIFO*, sits behind the replay buffer: an entry that leaves the
replay buffer (section "Replay buffer": age at least ``W``, data fetched or filled) and is a
write (port write, read-modify-write or write-back: every ``WR`` / ``WRA``) or a held read (below)
moves into it in the same cycle, with its issue time, instead of releasing. The retention FIFO
keeps issue order (its entries are all older than every entry of the replay buffer) and releases
from its head, one entry per cycle, when the head's age (core cycles since its issue) is above
``Wc`` (0 with retention off; an entry leaving the replay buffer is at least 1 cycle old). Above,
not at: releases may still run in the cycle the first low phase is in the input register (the
sequencer stops them from the next cycle), so a write whose pulse comes exactly ``Wc`` cycles
after its issue is still retained:

* a write: ``wslot_rel`` (its slot) to ``elb_dbuf``: the slot is freed then, exactly once;
* a held read: ``rd_rel`` to ``elb_dbuf``. In that cycle the replay buffer does not release a read
  of its own (its head waits one cycle): one ``rd_rel`` per cycle.

An entry that arrives in a cycle when the FIFO is empty and is already due leaves in that same
cycle (bypass), so with retention off (``Wc`` counts as 0, no read is held) every release comes in
the cycle it came before. Releasing stops, as in the replay buffer, while the alert sequencer
runs and while a phase of the ALERT_n input register is low; at the end of a sequence (step 6)
and in the uncorrectable path (step 7) the FIFO is emptied one entry per cycle, together with the
replay buffer (held reads with ``err`` in step 7).

Depth ``CFG.replay_depth`` (32 in ``vision_main``, 16 in ``dashcam_lite``). At most one column
command issues per core cycle (with write CRC on, 4 writes in 5 cycles in ``vision_main`` and 2 in
5 in ``dashcam_lite``), so the FIFO holds at most about ``0.8 Wc`` (``vision_main``) or
``0.4 Wc`` (``dashcam_lite``) entries. When its occupancy reaches ``replay_depth - 4``
(registered) the unit raises ``maint_stop[ELB_MAINT_SAFETY]`` on every rank, as for the replay
buffer, so it never overflows (assertion); a window larger than the depth allows costs
throughput, never correctness. ``CRC_STATUS.RETAINED`` shows the occupancy.

Parity: 4 interleaved parity bits per entry as in the replay buffer, computed when the entry moves
in and checked when it leaves and when the replay reads it; an error is source bit 2
(``RBUF``) of ``RAM_PARITY``.

Write-data slots
~~~~~~~~~~~~~~~~

A retained write keeps its slot allocated and counted in its port's ``held[p]`` (data buffer
specification, "Slot allocation"), so AW acceptance accounts for it: a port's quota and the SRAM's
slots cover retained slots as any other. The release depends only on the entry's age, never on a
new allocation, W data or the return of a read, so the wait of a port for a slot is bounded and
the write path never deadlocks, also with the write data SRAM full and every port writing: each
busy slot is either waiting for its W beats (the master's), queued in the write pool (issued under
the drain rules), or retained (released at most ``Wc`` cycles plus the replay buffer's head
order after its issue); none of these waits for a slot. The cost is throughput: a write stream
keeps about ``Wc`` cycles of writes in slots (about 19 slots at ``vision_main``'s 4 writes in 5
cycles and the reset ``Wc``; dashcam_lite's 8 slots then bound its write rate to 8 granules per
``Wc`` plus issue time). Software keeps ``Wc`` as small as the bound above allows.

Read hold
~~~~~~~~~

When a port read (``RD`` / ``RDA`` of source ``ELB_SRC_PORT``) is recorded in the replay buffer
with retention on, its granule ``{rank, bg, ba, row, col}`` is compared with the granule of every
write in the replay buffer and in the retention FIFO (all issued before it, none of them out of
the window); on a match the read's entry is marked *held*. The compare is registered: its result
is the held flag written with the entry (the command scheduler's issue register, one equality per
retained write and their OR, then the flag). A held read leaves the replay buffer under the usual
conditions and moves into the retention FIFO, which releases it at an age above ``Wc``: the
return buffer delivers its data only then, when every write issued before it has left the
window. After a
retry the read is replayed (it is in the list of step 5) and its return-buffer entry is written
again, so the data delivered is the one read after the re-issued write. A read that matches no
retained write is not held. Internal reads (read-modify-write, scrubber) have no return-buffer
entry and are not held (see "Status of this revision").

Retry sequence
~~~~~~~~~~~~~~

With retention on, the sequence of section "Replay sequence" runs on every qualified alert with
these differences:

* Step 2 also waits until the classification of every pulse of the sequence is known: the
  qualified alert has been low for at least 2 cycles (a pulse's class comes 1 cycle after it ends,
  section "ALERT_n classification").
* Step 5 replays the retention FIFO from head to tail first, then the replay buffer: that is the
  original issue order. A write is ACT, ``tm.rcd + 1`` cycles later WRA, then ``gap_col + 2``
  cycles (``wra_act`` includes the longer CRC burst); the data is fetched again from its slot and
  the DFI write path generates its CRC again; a held read is ACT and RDA.
* After the last step, an MRS of ``MR[r][5]`` to every populated rank (``tm.mod + 3`` cycles from
  each grant): software programs ``MR[r][5]`` with A3 = 0 (DDR4: writing 0 to MR5 A3 clears the
  CRC error status) and A4 = 0 (the parity error status, written also in step 4).
* Step 6 waits ``max(W, Wc) + 3`` cycles after the last command and the idle DFI interface, so a
  CRC pulse of a re-issued write is seen inside the sequence and restarts it; then the retention
  FIFO and the replay buffer are emptied.
* Limit. The sequence counts its pulses by class as they are classified, the one that started it
  included: ``n_crc`` write-CRC pulses, ``n_par`` CA parity pulses. When step 2 ends, the
  sequence is uncorrectable (step 7) if ``n_crc > CRC_CTRL.RETRY_MAX + 1`` (fault class
  ``WRITE_CRC``, uncorrectable) or ``n_par > REPLAY_CTRL.RETRY_MAX + 1`` (``CA_PAR_UE``), or for
  the reasons of step 7 that do not depend on a count (ALERT_n timeout, a lost read, a foreign
  command; ``CA_PAR_UE``). With the reset values (3) a write-CRC error is retried up to four
  times. With retention off the count of step 7 (restarts of any class) applies as before.
* Faults. At the end of a successful sequence (step 6) ``WRITE_CRC`` source bit 0 pulses once if
  the sequence saw a write-CRC pulse, as a correctable fault, and ``CA_PAR_CE`` if it saw a CA
  parity pulse. In step 7, ``WRITE_CRC`` pulses (uncorrectable) when ``n_crc`` passed its limit
  and ``CA_PAR_UE`` in the other cases; issue stays stopped (``safety_stop``) until
  ``INIT_CTRL.START``, held reads and the reads of the replay buffer answer SLVERR, every slot is
  freed. With retention on, a pulse's end no longer pulses ``WRITE_CRC`` by itself.
* Kind of ``WRITE_CRC``. The class is programmable (``elb_pkg::ELB_FAULT_PROG``): uncorrectable
  while ``CRC_CTRL.RETRY_EN`` = 0 (every write-CRC pulse, as before), and after an uncorrectable
  write-CRC fault until software clears ``FAULT_STATUS.WRITE_CRC``; correctable otherwise.
  ``FAULT_CLASS.UE`` bit 13 shows the kind.
* Overlap with CA parity. A CRC pulse merged with a parity pulse is one parity pulse; the retry
  covers it all the same, as every sequence with retention on replays the retention FIFO. A CRC
  pulse right after a parity pulse, or during the sequence, restarts it and counts in ``n_crc``.
  Either way no CRC error is lost: every write that can have caused it is still retained when the
  release stops at the pulse's first low phase, and is re-issued.

Detection bounds with retention on: ``WRITE_CRC`` (correctable) and ``CA_PAR_CE`` come at the end
of the sequence, whose duration is that of "Replay duration" with ``n`` the entries of both
buffers, a held read or write of the retention FIFO counted as a column entry, the second MR5
round (``2 + tm.mod + 3`` per populated rank) and ``max(W, Wc)`` in place of ``W``; ``WRITE_CRC``
(uncorrectable) comes at the end of step 2 of the sequence that passed the limit: at most
``max(3, D + 2)`` cycles after the last pulse's end at the DFI pins, ``D`` the drain of "Replay
duration", plus the releases of both buffers (one entry per cycle). ``fault_ue`` follows the
source bit 3 cycles later and ``irq`` 4 cycles later, as for every class.

Retry registers
~~~~~~~~~~~~~~~

* ``CRC_CTRL`` (0x874): ``RETRY_EN`` (0, RW, 0), ``RETRY_MAX`` (7:4, RW, 3).
* ``CRC_WINDOW`` (0x878): ``VALUE`` (7:0, RW, 24), ``Wc``.
* ``CRC_STATUS`` (0x87C, RO): ``RETRIES`` (15:0: replays started in sequences with a write-CRC
  pulse, a restart counting again; saturating, cleared by ``CNT_CTRL.CLEAR``), ``UE`` (23:16:
  uncorrectable write-CRC faults, saturating, cleared by ``CNT_CTRL.CLEAR``), ``RETAINED``
  (31:24: entries in the retention FIFO). The alert count is ``ALERT_CNT.CRC``.
* ``CRC_WIN_FIRST`` (0x880), ``CRC_WIN_LAST`` (0x884), RO: the granule addresses
  ``{rank, bg, ba, row, col}`` (right-aligned, the format of ``INJ_ADDR``) of the first and the
  last write re-issued by the first replay of the last sequence with a write-CRC pulse: the last
  alert's window of suspect writes (writes issued between the alert and the stop included);
  0 when that replay re-issued no write.
* Interrupt: the fault interrupt of class ``WRITE_CRC`` (``IRQ_ENABLE.FAULT`` bit 13).

Alert during training
~~~~~~~~~~~~~~~~~~~~~

During training (``train_i``, the init unit's ``training_o``: its ``TRAIN`` state) the commands on
DFI are the training MRS (MR1 with write leveling, MR3 with MPR operation, and their exits), the
MPR reads (maintenance RD, not recorded), and REF and ZQCS in the training sequencer's refresh
windows. The sequence runs as above with two differences: step 3 sends no PREA, and a foreign
maintenance RD (an MPR read of training whose request was shown before the alert) granted during
the sequence is allowed: it needs no wait of its own (its burst goes to the training sequencer,
which drops it, and no replayed command during training uses the data bus), so it adds only the
margin ``tm.rp + tm.mod + 6``. The replay (step 5) re-sends the recorded MRS in order, so the
device ends in the mode the training sequencer had set; a REF of the window is handed back
(section "Refresh hand-back") and the refresh unit issues it again in the training sequencer's
next refresh window (the alert sequence's refresh window opens only after init). ``active`` (``REPLAY_STATUS.ACTIVE``,
the output ``rp_active_o`` to the init unit's ``alert_i``) tells the training sequencer to hold off
and then repeat the step in flight (``doc/units/init.rst``, "CA parity alert during training");
``safety_stop`` tells it that the sequence ended uncorrectable.

Watchdogs and handshake timeouts
--------------------------------

DFI handshake watchdogs
~~~~~~~~~~~~~~~~~~~~~~~

Every timed condition of a DFI handshake has exactly one detector, a watchdog of
``elb_safety_wdog`` at the DFI pins, independent of the unit that drives the handshake (the init
sequencer runs the initialization handshake, the refresh unit the update handshakes and the
power-state manager the low-power handshake; none of them times a handshake for a fault, and
none reports a timeout of its own). Each watchdog counts the consecutive core cycles in which
its condition holds on the pins; when the condition has held for its bound ``B`` (``B`` = 0 turns
the watchdog off) it pulses its ``DFI_TIMEOUT`` source bit once and sets its bit in
``WDOG_STATUS`` (W1C), and it fires again only after the condition has ended. Detection bound:
the pins are registered, so the source bit is high in cycle ``t0 + B``, ``t0`` the first cycle
of the condition on the pins; ``fault_ue`` follows in ``t0 + B + 3``.

=================  ==================================================  ============================
bit (source)       condition on the DFI pins                           bound ``B``
=================  ==================================================  ============================
``INIT`` (0)       ``dfi_init_start`` high and ``dfi_init_complete``   ``DFI_TMO_INIT``
                   low
``CTRLUPD`` (1)    ``dfi_ctrlupd_ack`` high in the ``B``-th cycle of   ``CTRLUPD_TIME.MAX``
                   a controller-update handshake or later (the
                   handshake runs from the first cycle of
                   ``dfi_ctrlupd_req`` while the request or the
                   acknowledge is high): the PHY did not end its
                   update before tctrlupd_max
``PHYUPD`` (2)     ``dfi_phyupd_req`` high and ``dfi_phyupd_ack`` low  ``PHYUPD_RESP``
                   (tphyupd_resp)
``LP`` (3)         ``dfi_lp_ack`` high while ``dfi_lp_ctrl_req`` and   ``PWR_LP.WAKE_MAX``
                   ``dfi_lp_data_req`` are low (the PHY did not leave
                   low power after the requests fell)
``RDDATA`` (4)     read words expected (rddata_en words minus          ``DFI_TMO_RD``
                   rddata_valid words) and no ``dfi_rddata_valid``
``PHYUPD_HOLD``    ``dfi_phyupd_req`` and ``dfi_phyupd_ack`` both      ``PHYUPD_MAX[type]``,
(5)                high (the PHY update lasts longer than its type     ``type`` the registered
                   allows)                                             ``dfi_phyupd_type``
=================  ==================================================  ============================

For ``CTRLUPD`` the count is of the handshake, not of the condition: the source bit is high in
``t0 + B``, ``t0`` the first cycle of ``dfi_ctrlupd_req``, when the acknowledge is high in cycle
``t0 + B - 1``; an acknowledge that rises later still fires one cycle after it is seen.

Conditions that are not faults and have no watchdog: ``dfi_ctrlupd_req`` without
``dfi_ctrlupd_ack`` (the DFI lets the PHY ignore a controller update; the refresh unit ends the
request at ``CTRLUPD_TIME.MAX``), and a low-power request without ``dfi_lp_ack`` (the PHY
declines; the power-state manager withdraws the request after ``PWR_LP.RESP``). The bounds of
the update and low-power handshakes are the DFI timing parameters, programmed once in the
refresh and power-state registers, which also drive those units' handshakes; the safety
registers hold only the bounds of the init and read-data watchdogs.

One detector per handshake, and what the driving units still count:

* ``dfi_init_complete``: the ``INIT`` watchdog only (``DFI_TMO_INIT``, reset 2^22 - 1 core cycles,
  so firmware that leaves it alone has a bound). The init sequencer waits for the handshake
  without a timer; ``INIT_TIMEOUT`` times its maintenance grants and training waits only. A
  late ``dfi_init_complete`` raises ``DFI_TIMEOUT`` once (``WDOG_STATUS.INIT``, ``FAULT_CNT``
  of ``DFI_TIMEOUT`` + 1) and no ``INIT`` fault; the sequence continues when it comes.
* Controller update: the ``CTRLUPD`` watchdog only. The refresh unit holds ``dfi_ctrlupd_req``
  between ``CTRLUPD_TIME.MIN`` and ``CTRLUPD_TIME.MAX`` cycles, as the DFI specification requires
  of the controller (a length it drives, with one counter of the request's cycles); it compares
  no acknowledge against a bound and keeps its stop, without a timer, until the acknowledge falls.
* PHY update: the ``PHYUPD`` and ``PHYUPD_HOLD`` watchdogs only; the refresh unit counts nothing
  during a PHY update (it acknowledges once the channel is idle and releases when the request
  falls).
* Low power: the ``LP`` watchdog only (the power-state manager's ``PWR_LP.RESP`` is the DFI
  response window after which it withdraws a declined request, not a fault).

So each timeout raises exactly one ``DFI_TIMEOUT`` event, once per occurrence, counted once in
``FAULT_CNT``; no other class is raised for it.

An ``RDDATA`` timeout declares the reads in flight lost: the alert sequencer stops issue, flushes
the DFI read path (``rd_flush``: in-flight FIFO and hold registers emptied, the watchdog's count of
expected words cleared), and once the DFI interface is idle takes the uncorrectable path of step 7
(``CA_PAR_UE``, port reads of the replay buffer answered SLVERR and their return-buffer entries
freed, a read-modify-write read with no fill taken requested again by its write,
``safety_stop`` until ``INIT_CTRL.START``).

Age watchdogs: reads, from return-buffer reservation, by ``RD_TIMEOUT`` in the return buffer
(SLVERR, late data dropped); writes, from pool insertion, by ``WR_TIMEOUT`` in the write pool
(fault only, B was posted). Refresh deadline: the refresh unit's ``flt_ref_deadline_o`` pulse
(a device interval expired while the rank's device count was at the postponement limit, so the DDR4 limit
of postponed refreshes is broken), not its ``ref_deadline_o`` level, which is high at the limit
itself and is legal.

Error injection
---------------

``FAULT_INJECT.REQ`` (one RW bit per class) enables an injection; ``INJ_CTRL.STICKY`` selects the
mode: one-shot (0: one injection after each 0-to-1 write of the bit; write 0 and 1 to re-arm) or
sticky (1: every matching event while the bit is set). ``INJ_STATUS`` shows, per kind, that an
armed one-shot injection is still pending and counts injections made.

* ``ECC_CE`` or ``ECC_UE``: the next coded write burst (with ``INJ_CTRL.ADDR_MATCH``: the next whose
  granule address equals ``INJ_ADDR``) has the data bits of ``INJ_DATA_MASK`` and the check bits of
  ``INJ_CHECK_MASK`` inverted in beat ``INJ_CTRL.BEAT``, at the encoder output; software chooses
  one bit for a correctable and two for an uncorrectable error.
* ``CA_PAR_CE``: ``dfi_parity_in`` is inverted on the next ``INJ_CTRL.CA_COUNT`` commands (at least
  one) on the DFI.
* ``RAM_PARITY``: the stored parity of the next write into the RAM kind ``INJ_CTRL.RAM_SEL`` has
  its bit 0 inverted (``par_inv_i`` of ``elb_ram_1r1w``), so the read of that word reports
  ``RAM_PARITY``:

  - 0, write data SRAM: the next W granule written into it; the write path poisons the granule;
  - 1, return buffers: the next read fill of the lowest port filled in the cycle; while this
    injection is armed a fill does not bypass the RAM (section "Read return buffers" of the data
    buffer specification), so the next fill is the one hit even on an idle port; that
    granule answers SLVERR;
  - 2, replay buffer: the first command entering; the entry is reported when it leaves or is
    replayed;
  - 3, AXI async FIFOs: the next entry of the FIFO ``INJ_CTRL.AFIFO_CH`` (0 AW, 1 W, 2 AR, 3 B,
    4 R; 5 to 7 select none and the injection stays pending) of port ``INJ_CTRL.AFIFO_PORT``
    (a port number at or above the configured ports selects none) taken on its ``core_clk``
    side: for AW, W and AR (read in ``core_clk``) the next entry read has its parity check
    inverted in bit 0 (``rd_par_inv_i`` of ``elb_fifo_async``), for B and R (written in
    ``core_clk``) the next entry written has its stored parity bit 0 inverted
    (``wr_par_inv_i``); the entry is then marked as the section "RAM parity" states.

  The injection needs no crossing: every kind is made in ``core_clk``.
* In one-shot mode the write-data and RAM parity injections show as pending in ``INJ_STATUS`` until
  made; the CA parity injection while commands are still to be inverted. ``INJ_STATUS.COUNT``
  counts every inversion made (each CA command, each burst, each RAM word).

RAM parity
----------

Every RAM sits behind the common wrappers, which store parity per word and flag ``perr`` with the
read data; the owner forwards the flag as a ``RAM_PARITY`` source and marks the data erroneous
(SLVERR for read data, poison for write data). Sources: bit 0 the write data SRAM, bit 1 the return
buffers (``elb_dbuf`` ``perr_src_o``), bit 2 the replay buffer (4 interleaved parity bits per entry
in its flops, checked when an entry leaves and when the replay reads it), bit 3 the AXI async FIFOs
of the port front ends (2 parity bits per entry, ``flt_perr_o`` of each ``elb_port``).
``PARITY_STATUS`` (W1C) has one bit per kind.

AXI async FIFOs. The parity of an entry is checked on the read side while the entry is shown, and
an entry with a parity error is marked at its transfer; its fields cannot be trusted, so no DRAM
access uses them and the answer is an error:

* W (two beats per entry): the granule the beats belong to is written with the poison flag (the
  write data SRAM slot's poison bit), so DRAM holds the poison check pattern and every read of it
  answers SLVERR; the burst's other granules are written as usual, and its B answers SLVERR.
* AW: the burst is answered as a decode error: its W beats are taken and dropped, no DRAM access,
  SLVERR on B. AR: the burst is answered as a decode error: SLVERR on every R beat, data 0, no
  DRAM access. Such a burst counts as ``RAM_PARITY``, not as ``DECERR``. A corrupted ID or length
  goes into that answer as read; the fault output tells the SoC that the answer cannot be
  trusted.
* B: ``BRESP`` of that response is SLVERR (the write itself was made). R (one or two beats per
  entry): ``RRESP`` of the entry's beats is SLVERR.

One ``flt_perr_o`` pulse per port and cycle for AW, W and AR (core side); B and R are read in
``aclk`` and reach ``core_clk`` through a pulse synchronizer, errors within 3 ``aclk`` cycles of
one another counting once.

ECC boot self-test
------------------

Run by the init sequencer after ZQCL and before training (``BIST_CTRL.EN``, reset 1): known
patterns through the real encoder and decoder of ``elb_ecc`` with single and double errors injected
between them; a mismatch of the expected syndrome class pulses ``BIST``, sets ``BIST_STATUS.FAIL``
and holds init done low. The self-test does not touch DRAM.

Self-test failure injection (``BIST_CTRL.INJECT``, RW, reset 0): while set, every step of the
self-test inverts bit 0 of beat 0 of the encoder's coded burst in addition to the step's own error
mask, so the encoder output seen by the decoder is corrupted. Step 0 (all-zero pattern, no error
of its own) then decodes as a single-bit error where a clean word is expected: the self-test fails
at step 0 (``BIST_STATUS.FAIL`` = 1, ``FAIL_STEP`` = 0), ``BIST`` pulses 4 cycles after the
self-test's start (the detection bound of the table above), init goes to ``ERROR`` and init done
stays low. The field acts at the next self-test (a start of init); it never touches DRAM traffic.

Registers (offsets 0x800 to 0x8FF, and the fault rows)
------------------------------------------------------

``FAULT_STATUS``, ``FAULT_CNT[16]``, ``FAULT_CLASS``, ``FAULT_INJECT`` and ``IRQ_ENABLE.FAULT`` keep
their offsets (the class of ``FIREWALL`` is ``FW_CTRL.FAULT_UE``, doc/registers.rst, "Address
firewall"); their values now come from or go to the safety unit. Offsets 0x800, 0x818 and
0x81C are unused (the update and low-power watchdogs take their bounds from ``CTRLUPD_TIME.MAX``,
``PHYUPD_RESP``, ``PHYUPD_MAX[t]`` and ``PWR_LP.WAKE_MAX``).

==============  ======  =============================================================================
register        offset  fields
==============  ======  =============================================================================
REPLAY_CTRL     0x804   EN (0, RW, 1), RETRY_MAX (7:4, RW, 3)
ALERT_WINDOW    0x808   VALUE (7:0, RW, 12): the alert window ``W`` in core cycles
ALERT_TIMEOUT   0x80C   VALUE (15:0, RW, 1024): longest ALERT_n low time before ``CA_PAR_UE``
                        (0 = none)
REPLAY_STATUS   0x810   ACTIVE (0, RO), STOPPED (1, RO: ``safety_stop``), ATTEMPTS (7:4, RO: replays
                        started for the last alert), LAST_LEN (15:8, RO: entries of the last
                        replay), OCCUPANCY (23:16, RO)
DFI_TMO_INIT    0x814   VALUE (23:0, RW, 4194303): bound of the ``INIT`` watchdog (0 = off)
DFI_TMO_RD      0x820   VALUE (7:0, RW, 0)
WDOG_STATUS     0x824   INIT (0), CTRLUPD (1), PHYUPD (2), LP (3), RDDATA (4), PHYUPD_HOLD (5):
                        W1C
INJ_CTRL        0x830   STICKY (0), ADDR_MATCH (1), BEAT (6:4), RAM_SEL (9:8), CA_COUNT (23:16,
                        reset 1), AFIFO_CH (26:24), AFIFO_PORT (30:28)
INJ_DATA_MASK   0x834   MASK (31:0, reset 1): data bits 31..0 of the beat
INJ_CHECK_MASK  0x838   MASK (7:0): check bits of the beat
INJ_ADDR        0x83C   ADDR (31:0): granule address ``{rank, bg, ba, row, col}``, right-aligned
INJ_STATUS      0x840   ECC_PEND (0), CA_PEND (1), RAM_PEND (2), COUNT (15:8): RO
PARITY_STATUS   0x850   WSRAM (0), ROB (1), RBUF (2), AFIFO (3): W1C
BIST_CTRL       0x860   EN (0, RW, 1)
BIST_STATUS     0x864   DONE (0), FAIL (1), FAIL_STEP (15:8): RO
ALERT_CLS       0x868   GLITCH_MIN (3:0, RW, 1), CRC_MAX (15:8, RW, 24): nCK
ALERT_CNT       0x86C   CRC (15:0), PARITY (31:16): RO, saturating, cleared by
                        ``CNT_CTRL.CLEAR``
ALERT_STATUS    0x870   GLITCH (15:0, RO, saturating, cleared by ``CNT_CTRL.CLEAR``),
                        LAST_WIDTH (23:16, RO, nCK), LAST_CLASS (25:24, RO)
CRC_CTRL        0x874   RETRY_EN (0, RW, 0), RETRY_MAX (7:4, RW, 3)
CRC_WINDOW      0x878   VALUE (7:0, RW, 24): the CRC window ``Wc`` in core cycles
CRC_STATUS      0x87C   RETRIES (15:0), UE (23:16): RO, saturating, cleared by ``CNT_CTRL.CLEAR``;
                        RETAINED (31:24, RO)
CRC_WIN_FIRST   0x880   ADDR (31:0, RO): first write re-issued by the last retry
CRC_WIN_LAST    0x884   ADDR (31:0, RO): last write re-issued by the last retry
==============  ======  =============================================================================

Interfaces
----------

``elb_safety`` (core clock): ``csr_i``; ``cnt_clr_i``; ``init_start_i``; ``flt_src_i[16][8]``; ``row_issue_i`` / ``col_issue_i``
(the command scheduler's) and ``row_issue_o`` / ``col_issue_o`` (into ``elb_dfi_if``);
``wrd_req_valid_i`` (fetch count); ``rd_pop_i`` (completed read bursts of the DFI read path,
discarded or not); ``dfi_idle_i``; ``dfi_alert_n_i``; ``train_i`` (the init unit trains: no PREA in the alert
sequence); ``init_done_i`` (the init unit's done: a PHY update request opens the refresh window
only after it); ``rp_active_o`` (the alert sequence runs, ``REPLAY_STATUS.ACTIVE``, to the init unit);
``upd_hold_o`` (the DFI update handshakes held off, to ``elb_dfi_if``); ``pwr_wake_o`` (the
alert sequence runs: wake every rank, to ``elb_power``) and ``pwr_awake_i`` (every rank active,
no power command requested); ``ref_urgent_i`` (refresh at the postponement limit, per rank),
``rank_sr_i`` (ranks in self-refresh) and ``ref_back_o`` (REFs handed back, to the refresh
unit); the maintenance port
``maint_valid_o`` / ``maint_o`` / ``maint_ready_i`` / ``maint_stop_o[NR]``; ``rd_discard_o`` to the
DFI read path; ``wslot_rel_valid_o`` / ``wslot_rel_idx_o`` and ``rd_rel_valid_o`` / ``rd_rel_o``
to ``elb_dbuf``; ``rmw_lost_valid_o`` / ``rmw_lost_slot_o`` to ``elb_ecc``; ``par_inv_o`` to the
DFI command phases; the DFI handshake pins (inputs only,
``dfi_phyupd_type`` among them); ``afifo_inv_arm_o[NP][5]`` (AXI async FIFO parity injection
armed, per port and channel) and ``afifo_inv_done_i`` (made); ``init_start_i``; ``safety_stop_o``; ``fault_ce_o``, ``fault_ue_o``;
``sts_o`` (``elb_safety_sts_t``: fault status and counters for the register block, the fault
interrupt, replay, watchdog, injection, parity, self-test and ALERT_n classification status).

``elb_safety_refback``: ``win_i`` (``W``, 0 without CA parity), ``push_i[NR]`` (a REF to the rank
recorded in the buffer), ``alert_i`` (the qualified alert),
``par_i`` (a pulse classified as CA parity), ``capture_i`` (the sequencer's ``capture_o``: the
hold ends in a replay), ``clear_i`` (the buffer's release at the resume or in step 7),
``sr_i[NR]``; ``back_o[NR]`` (one pulse per REF handed back).

``elb_safety_alert``: ``csr_i`` (``safety.glitch_min``, ``safety.crc_max``);
``cnt_clr_i``; ``dfi_alert_n_i[R]`` (the DFI pins, registered inside); ``alert_o`` (qualified
alert level to the sequencer), ``alert_raw_o`` (ALERT_n low on a phase of the input register,
for the release hold), ``par_evt_o`` (a pulse is decided CA parity), ``crc_evt_o[2]`` (write-CRC
pulses ended, registered: the ``WRITE_CRC`` source bits), ``sts_o`` (counts, last width and
class).

Assertions
----------

Replay buffer and retention FIFO never overflow (retained count never above the depth); at most
one release per cycle of each kind; a released slot is busy and released once (``elb_dbuf``); the
retention FIFO releases nothing while the sequence runs, except when it is emptied; a held flag
only on a port read; stop held from the
alert to the end of the replay; no command of the command scheduler issues while the replay drives
the mux; no command of the sequence while a DFI update handshake runs; this unit's own
maintenance command is on ``row_issue_i`` two cycles after its grant; a read is released as lost
only while the DFI interface is idle; a read release names a reserved return-buffer entry (in
``elb_dbuf``); no REF
replayed; the kept and handed-back REF counts of a rank never past their 3-bit range; no capture
in a release cycle. Classification: a
pulse gets exactly one class; no ``WRITE_CRC`` source without a pulse end; the qualified alert
never rises for a pulse shorter than ``GLITCH_MIN``.

Status of this revision
-----------------------

Built: fault reporting (``elb_safety_flt``), the replay buffer, the alert sequencer and the
command mux, the read discard in the DFI read path, the held write-slot frees and return-buffer
deliveries, one DFI watchdog per timed handshake condition (the refresh unit and the power-state
manager report none of their own), the refresh deadline from the refresh unit's pulse, CA parity,
write-data and RAM parity injection (the return-buffer injection without bypass, the AXI async
FIFO injection by channel and port), replay-buffer parity, parity on the AXI async FIFOs with the
marking of the affected data, the ECC boot self-test (``elb_ecc_bist``, run by the init
sequencer), the lost-read handling, the maintenance gate, the fault class ``FIREWALL`` with its
programmable kind (its detector is the port front end's address firewall), the ALERT_n
classification, the alert sequence without PREA during training, the write-CRC retry (retention
FIFO, read hold, retry sequence, the ``CRC_*`` registers), the REF hand-back and the wake of ranks
in power-down by the alert sequence.

Tests: the top-level tests of this unit in the CI list (``dv/tests/ci_tests.txt``, both
configurations unless noted): ``ca_parity_replay``, ``alert_b2b``, ``safety_corner``,
``fault_inject``, ``fault_inject_data``, ``fault_detect``, ``fault_both`` (``dashcam_lite``),
``dfi_tmo_once``, ``init_grant_timeout``, ``train_alert``, ``wr_crc_rate``, ``wr_crc_inject``,
``wr_crc``, ``wr_crc_persist``, ``wr_crc_rd_hold``, ``wr_crc_race``, ``recovery_start``,
``recovery_rmw``, ``recovery_rmw_pool``, ``replay_ecc_once``, ``ref_urgent_alerts``,
``alert_power_down``, ``replay_no_bank_issue``, ``crc_no_bank_issue``, ``ref_deadline_alerts``
and ``ref_deadline_restarts`` (``vision_main``); the unit testbenches ``safety_flt``,
``safety_alert`` and ``safety_refback`` (seeds 1 and 2, ``dv/unit/unit_tests.txt``). None of them
but ``ref_deadline_restarts`` is a listed known failure; results:
README, verification status and known issues. The lost-read path runs only with the PHY model's
dropped-burst hooks: in ``fault_detect`` (one port read dropped: SLVERR and the stop) and in the
second case of ``recovery_rmw`` (the read-modify-write read of a partial write dropped, with every
read of the 1,000 cycles after it; after the recovery start that write issues and the pools
drain).

Checks outside the suite, not repeated on this revision: an injection into each of the five async
FIFOs of a port showed the marking stated above; glitch, write-CRC (7, 8 and 24 nCK, one right
after a parity pulse) and parity (25 and 60 nCK) pulses at 1:4 driven into ``elb_safety_alert``
alone gave the counts, source bits and last-pulse fields of this page; one CA parity error
injected into a training MRS (write-leveling entry and exit, MPR entry) or MPR read (gate and eye
sweeps, the last eye read) at bring-up gave one ``CA_PAR_CE`` each time, the step repeated
(``TRAIN_STATUS.REPEATS`` = 1) and training passed with every lane within one tap; ``wr_crc_rate``
with the retry on (``Wc`` 24) in ``dashcam_lite`` does not sustain the 5-nCK write stream, as the
eight write-data slots are held for the window ("Write-data slots").

Not run: a rank in self-refresh at an alert. Internal reads (read-modify-write, scrubber) are not
held: a partial write or a scrub write-back of a granule right behind a write with a CRC error can
merge the corrupted data.
