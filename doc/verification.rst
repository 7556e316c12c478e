Slothbear-PFC verification
==========================

Testbench
---------

The top-level testbench is ``slb_tb`` (``dv/slb_tb.sv``).
It instantiates ``slb_top`` with ``NUM_PORTS`` and ``NUM_PRIOS`` (defaults 16
and 8), connects every port by name to the interface ``slb_if``, generates
the clock and starts one test, chosen with ``+TEST=name`` and seeded with
``+SEED=n``.
The file list is ``dv/slb_tb.f``, with paths relative to the repository root.

The classes hold one virtual interface type, ``slb_vif``, whose size is
fixed when the testbench is compiled, by the macros ``SLB_NUM_PORTS`` and
``SLB_NUM_PRIOS`` (16 and 8 when not defined).
The same macros set the parameters of ``slb_tb`` and so of ``slb_top``, and
a build whose top parameters differ from the macros does not compile.
The environment, the reference model, the scoreboard and the bound checkers
take the size from there, and a test states the smallest size it is written
for (``min_ports`` and ``min_prios``, 16 and 8 unless it sets them).
A test built below its size fails at once with the sizes in its reason.
Tests written for reduced sizes fold the ports and priorities they name into
the configured ones with ``port_at(k)`` and ``prio_at(k)`` (*k* modulo the
size).

The environment (``dv/env``) contains these parts:

.. list-table::
   :header-rows: 1

   * - class
     - job
   * - ``slb_adm_driver``, ``slb_rel_driver``
     - drive the three admission and release lanes from a schedule keyed by
       clock, with random field values on idle lanes
   * - ``slb_apb_master``
     - APB4 transfers in order, with an optional random idle gap between
       them, and drops the transfer in progress when the block is reset
   * - ``slb_mac_model``
     - one MAC per port on the PFC request channel, with a per-port
       percentage of clocks with ``pfc_req_ready`` low and forced stalls,
       and a log of every frame taken
   * - ``slb_reset_driver``
     - asserts and releases ``rst_n`` at scheduled clocks
   * - ``slb_adm_monitor``, ``slb_rel_monitor``
     - pair each request with the response on its lane 4 or 6 clocks later
       and count what was seen
   * - ``slb_traffic``
     - random admissions at a set rate, and releases of the packets that
       were admitted; in scheduler mode a packet leaves as a transmitted
       release only in a clock where its queue is eligible, and as a
       discard release while its queue is flushed
   * - ``slb_rx_driver``, ``slb_rx_frame``
     - MAC Control frames on the receive stream, one beat a clock while
       ``rx_tready`` is high, with optional gaps, packed or scattered
       ``rx_tkeep``, an extra beat, the port and the bad-frame flag in
       ``rx_tuser``; builders for PFC and PAUSE frames and for a frame that
       fails exactly one check; a frame cut by a reset is dropped
   * - ``slb_rx_monitor``
     - rebuilds every frame the block took from the stream, as the
       specification reads it
   * - ``slb_credit_driver``
     - one TX FIFO per queue, filled by the transmitted releases the
       block took and drained at the port speed (``speedup`` multiplies
       it), returning the cells on the three credit-return lanes after a
       random delay; a disabled port's FIFO is discarded; started direct,
       it returns cells at the clocks the test gives instead, down to the
       clock of the release itself
   * - ``slb_rand``
     - a seeded generator, so that both simulators draw the same stimulus

A single process changes the inputs right after each rising edge, and the
monitors and the scoreboard sample at the falling edge.
The scheduler mode and the credit driver read the model rather than the
design: the vector of the next clock is the model's once the scoreboard has
stepped the current clock (event ``sb.stepped``), and the credit driver
fills its FIFOs from the consumptions the model took.
The scoreboard still compares the design's vector with the model's in every
clock, so a design that differs fails there.
Clock *c* of the specification is the *c*-th rising edge since time zero in
both.
Expected values come only from the reference model in ``dv/model``, which the
scoreboard steps every clock and compares with every output.
The tests choose stimulus, such as the exact length that meets a threshold,
from the register settings they wrote and from the model state, and never
from the design's outputs.

Every test starts from reset, ends by waiting for the last response, and
passes when the scoreboard counted no error and made checks, every request
was answered in its slot, and its own coverage checks hold.
It then prints one line, ``TEST PASSED name seed=n`` or
``TEST FAILED name seed=n reason``.
A cycle watchdog fails the test when it runs past its clock limit, which
``+MAX_CLOCKS=n`` overrides.
``+TRACE_ADM``, ``+TRACE_REL``, ``+TRACE_APB`` and ``+TRACE_PFC`` print every
response, register transfer and PFC request.

Writing a test
--------------

A test extends ``slb_base_test`` (``dv/tests/slb_base_test.sv``), overrides
``body()`` and, where it needs them, ``end_checks()``, and is added to
``slb_select_test`` in ``dv/tests/slb_test_select.sv`` and to the file list
ahead of that file.
``body()`` starts in the first clock with ``ready`` high.

.. list-table::
   :header-rows: 1

   * - helper
     - use
   * - ``now()``, ``later(n)``, ``wait_clocks(n)``, ``wait_until(c)``,
       ``wait_sampled()``
     - clock index and waits, returning right after the inputs of a clock
       were driven, or after its falling-edge sample
   * - ``adm_item(...)``, ``rel_item(...)``, ``random_adm()``
     - requests with the given fields
   * - ``adm_at(c, lane, item)``, ``rel_at(c, lane, item)``
     - present a request on a lane at a future clock
   * - ``adm_send(...)``, ``rel_send(...)``
     - present up to three requests in the next clock and wait for it
   * - ``reg_write``, ``reg_read``, ``apb_post``, ``apb_access``
     - register accesses, failing the test on an unexpected PSLVERR, or
       returning the transfer as it ended
   * - ``program_pg``, ``program_port``, ``commit``, ``commit_all``,
       ``set_pool_size``, ``set_port_enable``, ``set_port_mode``,
       ``set_ghdrm_size``
     - firmware writes of the shadow banks and global settings
   * - ``read_counters``, ``read_pool_counters``, ``read_pg_counters``
     - counter reads, compared by the scoreboard
   * - ``reset(hold, at)``
     - a reset at a clock, returning the first clock with ``ready`` high
   * - ``release_all()``, ``check_empty()``
     - release every cell the monitors saw admitted, and fail when the
       model still holds cells
   * - ``read_rx_stats()``
     - reads PFC_RX, PAUSE_RX, RX_REJECT and WD_STORM of every port,
       REJECT_REASON 1 to 6 and INT_STATUS, compared by the scoreboard
   * - ``fail(reason)``, ``check(condition, reason)``
     - record a failure, reported once at the end
   * - ``env.mac``, ``env.apb``, ``env.adm_mon``, ``env.rel_mon``, ``sb``
     - MAC backpressure and frame log, the register master, the response
       logs and the scoreboard with its model accessors

Tests of statistics and interrupts extend ``slb_stat_base_test``
(``dv/tests/slb_stat_base_test.sv``), which adds ``stat_read``,
``stat_write``, ``stat_clear``, ``read_all_stats`` and ``read_random_stats``.

Test plan
---------

The regression is ``dv/tests.list``, one run a line: the test, its seed, an
optional size written as PORTSxPRIOS (16x8 when left out) and an optional
``xfail`` for a known failure.
A size has 1 to 16 ports and 1 to 8 priorities, the room of the register
map.
The test runner and the coverage report refuse a line they cannot parse.
Each test runs in both simulators from a random initial state of the design
with assertions on.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
     - specification or review
   * - ``adm_full_rate``
     - three random admissions every clock for 4,000 clocks with releases
       at the same rate, a light load and then one that keeps the pools at
       their thresholds, with some lossless PGs and MAC backpressure
     - Admission, Processing order, Release
   * - ``adm_min_shared_boundary``
     - three lanes of one clock on one PG at the boundary between minimum
       and shared, in every lane position, with a release of the same PG in
       the same clock (not seen) and in the clock before (seen), and
       lossless PGs at the boundary between minimum and headroom
     - Processing order, Admission, Where requests meet
   * - ``adm_alpha_sweep``
     - every alpha code 0 to 15 with the length one cell over and exactly at
       the dynamic threshold, below alpha 1 both at equality and with the
       largest slack that rounding could turn into a pass, alpha 1/128 with
       F 20,000, S 10 and n 63, and a release of shared cells one clock
       before the boundary admission, with the pool nearly full and with the
       pool lowered below its use
     - Admission (shared test), DR-7, DR-12
   * - ``adm_fill_buckets``
     - lossless and lossy PGs filled to the limit of each bucket, drop
       reasons 3, 4 and 5, the global headroom pool shared by two PGs, a
       minimum moved between PGs by commits so that the limits pass 32,768
       cells, filling to exactly the buffer size, the lossless-drop
       interrupt
     - Admission, Per-port shadow banks, Registers
   * - ``adm_bad_len_port_off``
     - lengths 0, 1, 63, 64, 65, 128 and 255, disabled ports by PORT_ENABLE
       and by every PORT_MODE, bad length ahead of disabled port, mode and
       enable changes under full-rate traffic, releases of disabled ports
     - Admission, PFC transmit (enabled port), Release
   * - ``commit_mid_burst``
     - shadow writes and single-write commits of one and of several ports
       during full-rate traffic, empty and unchanged commits, and a PG
       holding shared cells moved to another pool and back, then drained to
       zero
     - Per-port shadow banks, Admission (service pool), DR-5
   * - ``rel_drain_underflow``
     - drain in reverse order (global headroom, headroom, shared, minimum)
       with counter reads after each step, three releases of one PG in one
       clock, underflow of the PG, of the queue and of a later lane, bad
       release lengths, releases of disabled ports, the underflow interrupt,
       every counter read back after the drain
     - Release, Counters and watermarks, Registers
   * - ``reset_under_traffic``
     - six resets at random clocks under full-rate traffic and register
       traffic, an admission, a release and a register access in the first
       clock with ``ready`` high, and a transfer started while ``ready`` is
       low
     - Clock and reset
   * - ``apb_errors``
     - PSLVERR on unmapped addresses and on writes of read-only registers
       with no state change, reads of every register kind, reads of
       write-only registers, byte strobes, field widths, ignored address
       bits, back-to-back and spaced transfers, watermark clears including
       the selections that restart nothing, the write-one-to-clear status
     - Registers, Counters and watermarks
   * - ``random_regression``
     - random traffic on all or a few PGs, threshold sets drawn with
       ``randomize()``, commits, port enables and pool sizes under traffic,
       MAC backpressure and stalls, random pause time and gap, occasional
       resets (``+EPOCHS=n`` lengthens it); received PFC, PAUSE and rejected
       frames, credit returns, releases under the scheduler's contract, the
       watchdog enabled in either mode and random receive modes
     - all of the above, PFC transmit through the scoreboard
   * - ``pfc_xoff_latency``
     - 16 trials each of the three XOFF triggers (a charge to PG headroom,
       to global headroom, and a shared charge that takes the level to
       XoffThreshold) on random PGs and lanes, with the fill before the
       trigger in the clocks just before it or in an earlier lane of its
       clock, admissions of other ports in the same clocks and MAC
       backpressure in half the trials; the latency from the admission to
       the first valid request with the PG's bit and a nonzero time is
       checked against the budget of 6 clocks and the scoreboard's log, and
       the worst case of each trigger is printed
     - PFC transmit, DR-11
   * - ``pfc_xoff_after_xon``
     - an XON frame of priority 4, held by the MAC and taken at a chosen
       clock, with priority 3 of the same port going XOFF from 3 clocks
       before to 4 clocks after that frame, MinGap 200; the XOFF reaches
       the port within 6 clocks in every case
     - PFC transmit, DR-2
   * - ``pfc_xoff_after_refresh``
     - the same with a refresh frame of priority 4 (PauseTime 200) in place
       of the XON frame
     - PFC transmit, DR-2
   * - ``pfc_port_reenable``
     - a PG in XOFF, with its frame taken or still pending under
       backpressure, and a second PG set to XOFF by a threshold commit while
       the port is disabled, by PORT_ENABLE and by PORT_MODE (8 x 100G for an
       odd port, 2 x 400G for an even one); no request while the port is
       disabled, and both XOFFs in the request 2 clocks after the enabling
       write completes, inside the gap of the last frame
     - PFC transmit, DR-16, DR-6
   * - ``pfc_xon_owed``
     - priority 3 drains to its XON level inside the gap that its XOFF frame
       started, rises above XonThreshold and below XoffThreshold, priority 4
       goes XOFF and its frame is taken without the withheld XON, PFC_STATE
       shows the owed XON, and the XON is sent once priority 3 drains again
     - PFC transmit, Registers, DR-18
   * - ``pfc_merge_gap_refresh``
     - a second XOFF and an XON merged into a request that the MAC holds and
       taken as one frame, an XON-only request that falls without a frame
       when the level rises again, refresh and XON-only frames at least
       MinGap + 1 clocks after the frame before, and refresh intervals of
       PauseTime / 2 quanta checked against the quantum rate in
       16 x 50G, 8 x 100G and 2 x 400G on ports 0 and 8
     - PFC transmit, Port quantum tick
   * - ``pfc_backpressure_random``
     - random traffic on lossless PGs of ports 0 to 7 with random
       thresholds, in fill and drain phases, random ``pfc_req_ready``
       backpressure and stalls on every port, and PauseTime and MinGap
       changed under traffic, for about 9,000 clocks; at least 20 XOFF
       events within 6 clocks, 10 XON and 5 refresh-only frames, and every
       PG back in XON with no XON owed after the drain (``+EPOCHS=n``
       lengthens it)
     - PFC transmit
   * - ``incast_8to1_lossless``
     - eight 50G senders on priority 3 of ports 0 to 7 into queue 12.3,
       drained at 50G, with a link-partner model per port, until every
       sender has seen three XOFF to XON cycles and three refresh frames;
       no lossless drop, every XOFF within 6 clocks, the headroom
       watermarks read over APB, every counter zero after the drain, and
       the captured PFC frames decoded by Scapy and tshark; the MAC models
       hold ``pfc_req_ready`` low for up to one 9,216-byte frame
     - PFC transmit, Admission, Counters and watermarks
   * - ``incast_8to1_ghdrm``
     - the same incast with a commit in mid-burst that lowers XoffThreshold
       below every PG's level and alpha to 1/16, and 16 cells of PG
       headroom; the first XOFF of every PG raised by the level compare,
       admissions charged to global headroom, no lossless drop, every XOFF
       within 6 clocks, and the captured PFC frames decoded by Scapy and
       tshark
     - PFC transmit, Admission, Per-port shadow banks
   * - ``adm_buffer_churn``
     - three admissions every clock against the buffer total (minimum limits
       above the buffer) and then against the dynamic threshold of a
       3,000-cell pool at alpha 8, with releases whenever the use is near
       the limit, so admissions meet the limit one and two clocks after
       release credits
     - Admission, Processing order, DR-12, DR-14
   * - ``rel_lane_collisions``
     - three releases of one PG every clock, often on one queue, behind the
       earlier lanes of their clock, while admissions to another queue are in
       flight every clock, until the PG and its queues run dry and underflow
     - Release, Processing order
   * - ``apb_strobes``
     - random byte strobes on every shadow bank field, the ECN parameters and
       the global settings, each read back, with commits of random port masks
       under partial strobes and reads of the active bank
     - Registers, Per-port shadow banks
   * - ``ecn_ramp``
     - Kmin 300, Kmax 1,500, Pmax 30,000 and Slope 12,000 committed on
       three queues of one egress port, each released on its own lane;
       every lane admits and releases the same length on its queue every
       clock, so each release sees the depth of the point (299, 500, 800,
       1,200 where Pmax caps the ramp, and 1,500), for 20,001 ECT releases
       per depth at three a clock; the measured fraction must be within
       2 percentage points of the probability computed from the register
       values, and non-ECT and discarded releases at Kmax are never marked
     - ECN marking, Per-port shadow banks
   * - ``ecn_random``
     - ECN parameters drawn per queue (ramps, Kmax below Kmin, Kmax 0,
       reset values, unconstrained values, Kmin equal to Kmax), rewritten
       and committed under traffic at up to three admissions and releases a
       clock on one to four egress ports, with mixed ECT and discard, a
       reset in mid-traffic followed by a full reprogram, and bad release
       lengths on a queue that marks everything; besides the scoreboard's
       check of every mark, at least 1,000 marks, marks on the ramps and
       with Kmax below Kmin, every eligible release marked under Kmax 0,
       and no mark under the reset values or on non-ECT, discarded or
       bad-length releases
     - ECN marking, Per-port shadow banks, Clock and reset
   * - ``commit_all_ports``
     - six rounds in which every threshold of every port's shadow bank is
       written over APB and committed by one write of the full port mask,
       under three admissions and three releases every clock; the two sets
       differ in MinLimit (2,000 and 0), so the bucket shows the set used,
       and each round places its own admissions on three ports in the
       commit clock and the clock after, covering every port; the commit
       must complete in the planned clock and the admissions must use the
       old and the new set
     - Per-port shadow banks, Where requests meet, PFC transmit
   * - ``stat_counters``
     - three admissions and releases a clock with drops of every reason
       (bad lengths, a disabled port, the buffer total with a pool larger
       than the buffer, lossy and lossless limits), ECN ramps and a queue
       that marks every ECT release, and PFC frames on most ports; DROP_PG,
       DROP_REASON, ECN_MARK and PFC_TX loaded near 0xFFFFFFFF under traffic
       and read until the model shows the wrap, writes with partial byte
       strobes, STAT_CLEAR without its byte strobe, with bit 0 clear, and
       then under traffic; thirty DROP_REASON reads after the clear compared
       with the drops that the monitors counted up to two clocks before the
       read, every statistic address read under traffic and after the drain,
       and the model's DROP_PG, DROP_REASON, ECN_MARK and PFC_TX compared at
       the end with the responses and frames seen since the clear
     - Statistics, Where requests meet, DR-10
   * - ``int_causes``
     - the lossless-drop and release-underflow causes read as clear in the
       clock of their event and as set in the next, writes of zero, without
       the byte strobe and to the upper bytes, one cause cleared at a time,
       a clear with the event one clock before, in and after the clearing
       clock, a clear of one cause in the clock that raises the other, three
       events of each cause in one clock, ``irq`` under every INT_ENABLE
       mask, and random register traffic while drops and underflows arrive
     - Interrupts, Where requests meet
   * - ``apb_map``
     - first, last and a random address of every hole in the map (global
       block, offsets 0x14 to 0x1C of a priority, 0x180 to 0x1FF of a port
       in both banks, 0x5000 to 0x7FFF, counter offsets 0x18 and 0x1C,
       0x9430 to 0x9FFF, DROP_REASON 0, 6 and 7, REJECT_REASON 0 and 7,
       0xA580 up) written and read with PSLVERR and zero data, writes of
       every kind of read-only register, reads of COMMIT, WM_CLEAR and
       STAT_CLEAR, back to back and with idle clocks, and a read-back of the
       registers, banks, counters and statistics that a stray write could
       have reached
     - Registers
   * - ``reset_apb_write``, ``reset_apb_read``
     - twelve resets under full-rate traffic, with a write (or a read) whose
       setup, first or second access clock is the one in which ``rst_n``
       falls; after each, a transfer set up two clocks before ``ready``
       rises, one clock before, or in the first ready clock, which must end
       in the clock the model gives, and the cut write's register read back
       at its reset value; the bound checkers run in both simulators
     - Clock and reset, Registers
   * - ``pfc_rx_storm``
     - 200 back-to-back frames of ``dv/tests/cases/pfc_rx_storm_frames.hex``
       (PFC frames with mixed class-enable vectors and times and a few PAUSE
       frames, built by Scapy with ``dv/scripts/gen_pfc_rx_frames.py``) in
       each of 2 x 400G, 8 x 100G and 16 x 50G, moved onto the mode's ports
       except one in five, with packed, scattered and extra-beat
       ``rx_tkeep``; a full 65,535-quanta pause at each speed, a time of 1
       at 400G loaded at phase 0.89 to 0.92, a time of 1 at 50G at phase
       0.985 or above, and four loads at random phases per speed; every
       pause end seen on the design's ``egr_eligible`` must lie within one
       clock of f + 2 + T x 3072 / 625, 1250 or 5000 (computed by the test),
       and a time of zero must free the queue at f + 3; the post-check
       decodes every frame taken with Scapy and tshark and compares the
       opcode, vector and times with the test's reading; the test list runs
       it as ``pfc_rx_storm_400g``, ``pfc_rx_storm_100g`` and
       ``pfc_rx_storm_50g``, one speed each, side by side, because the full
       pause at 50G alone takes 322,000 clocks
     - PFC receive, Quantum tick, DR-1, DR-9
   * - ``pfc_rx_directed``
     - a nonzero time on a disabled class, a time of zero acting two, one
       and zero clocks before the timer's expiry and one after it, a new
       time in the clock before the expiry and in the expiry clock (one
       eligible clock, then paused), PAUSE and PFC frames in each receive
       mode with PAUSE time zero, and every reject reason four times (the
       bad flag on any beat, short, long and FCS-length frames, a flipped
       destination bit, EtherType and opcode, receive mode off or the other
       opcode's, a disabled port, PAUSE in PFC mode) on frames that would
       pause every class, checked on the design's vector at f + 3
     - PFC receive, Where requests meet
   * - ``pfc_qpc_speeds``
     - QPC_50G, QPC_100G and QPC_400G each written with two values that
       are not their reset values (0x0123457 and 0x0800001,
       0x1000000 and 0x0A5A5A5, 0x2C0FFEE and 0x1FFFFFF, the last two of
       which yield 2 or 3 quanta a clock and hold the phase still), and
       three pauses at each value in the port mode that uses it, one of
       them a time of 1; with Q constant every pause must end exactly at
       f + 2 + ceil(T / Q) (computed by the test), so a time of at most Q
       quanta never shows; a QPC write in mid-pause at 50G and at 400G,
       whose end must lie between the ends at the old and the new value;
       pauses on ports 0, 1, 2 and 8 loaded at 50G that run on through
       8 x 100G, 2 x 400G and mode 3 (no port, on QPC_50G) with
       PAUSE_STATE read on all four ports in each mode, then end at 50G;
       the scoreboard compares the vector and the reads with the model
       every clock
     - Quantum tick, PFC receive, Registers
   * - ``egr_watchdog``
     - a lossless PG charged into headroom and global headroom while every
       class of its egress port is paused for 65,535 quanta, the watchdog
       at a short tick in recovery mode and then in drop mode, the
       scheduler releasing only eligible or flushed queues; storms while
       the PG holds headroom, eligible clocks during recovery, flush bits in
       drop mode, no drop on the PG, every counter zero after the drain;
       before that, priority 3 packets in traffic classes 3 and 5 of a port
       whose partner pauses priority 3, where class 3 holds and storms and
       class 5 stays eligible, and then a paused queue with cells at both
       ends of WD_LIMIT, where a limit of 0 at a 4-clock tick storms at the
       first tick of the stall and a limit of 0xFFFF with WD_TICK at 0
       storms once, at the 65,535th tick, each storm followed by recovery
     - PFC watchdog, Egress credits and eligibility, DR-13
   * - ``egr_credit``
     - one priority borrowing 50 shared cells while another returns its 10
       reserved cells first, with CRD_USED and CRD_SHR_USED read against
       the values the sequence gives; a port turned off by 8 x 100G with
       280 borrowed cells in its FIFO, its credit read as zero, two late
       returns ignored with no error, and the port back in 16 x 50G with full
       credit; three 63-cell releases to one queue in
       each clock in which it is eligible with its reserved credit exactly
       at the threshold of 378, and one 63-cell release to each of three
       priorities with 378 shared cells and no reserved credit, 12 rounds
       each; random traffic under the scheduler's contract on every port
       with random credits, thresholds and return delays and no credit
       error, then thresholds below the contract and excess returns, where
       errors must occur; every credit zero after the drain
     - Egress credits and eligibility, DR-3, DR-4, DR-15, DR-17
   * - ``egr_mode_change``
     - full-rate traffic under the scheduler's contract with returns at 32
       times the port speed, changed from 16 x 50G to 8 x 100G and then to
       2 x 400G in mid-traffic; flush bits on the ports turned off, their
       queues drained by discard releases, no credit error, every counter
       and credit zero after the drain
     - Egress credits and eligibility, PFC transmit, DR-6
   * - ``egr_reset``
     - five resets under traffic, credit returns and a receive stream that is
       never empty, so that each reset cuts a frame and a frame's first
       beat is taken in the first clock with ``ready`` high, together with a
       credit return on a random lane; the watchdog in drop mode
     - Clock and reset, PFC receive, Egress credits and eligibility
   * - ``egr_contract``
     - a scheduler that keeps the contract issues three 63-cell releases
       in every clock in which the vector allows them, first to one queue
       whose reserved credit equals the threshold of 378 with no shared
       credit, then over the eight queues of the port on a shared credit of
       378 with no reserved credit, then at the reset credits, with return
       rates and delays drawn again every 100 clocks; the reset thresholds
       read as 378, the peak reserved and shared use reach 378 exactly, the
       vector holds releases back, no credit error occurs, ``irq`` with
       only the credit-error cause enabled stays low, and the port's credit
       registers, read throughout, are zero after the drain
     - Egress credits and eligibility, DR-4
   * - ``egr_contract_tight``
     - six 63-cell releases in the first two clocks in which the queues
       are eligible, on a reserved credit alone and on a shared credit
       alone, each with the credit and its threshold at 378 and then at
       377; at 378 neither the model nor ``irq`` shows a credit error, at
       377 the model has one and ``irq`` rises
     - Egress credits and eligibility, DR-4
   * - ``egr_shared_hog``
     - class 3 of a port sends until its reserved credit and the port's
       shared credit no longer cover the threshold while the MAC keeps its
       cells, a PFC frame then pauses it, and class 5 sends at full rate on
       its reserved credit with returns 0 to 6 clocks after each release;
       class 3 is never eligible, class 5 is eligible in every clock in
       which its own cells outstanding, counted from the ports, leave 378
       of its 384 reserved cells, and it sends all its packets
     - Egress credits and eligibility, DR-19
   * - ``egr_reserved_only``
     - a port with a shared credit of zero at the reset reserved credit
       and thresholds (read back as 384, 378 and 378), every class
       eligible two clocks after the port is enabled, then traffic on its
       eight queues with random returns; every class sends, no borrow,
       shared use or credit error occurs, the reserved-term check from the
       ports holds, and the credits read zero after the drain
     - Egress credits and eligibility, DR-19
   * - ``egr_zero_latency_mac``
     - a MAC that returns every release on a credit-return lane in the
       clock of the release, at three 63-cell releases a clock to one queue
       and then over the eight queues of a port; the vector never holds a
       release back, no credit error occurs, and CRD_USED and CRD_SHR_USED
       of every queue and port read zero after the drain
     - Egress credits and eligibility, Where requests meet, DR-20
   * - ``egr_lane_boundaries``
     - releases in the clock before a PORT_ENABLE write completes (not
       counted), in its completing clock and after it (counted); a return
       with nothing to repay two clocks before the completing clock (no
       error) and one clock before, in and after it (a return underflow
       each); a release and returns presented in the clocks before ``ready``
       rises, none of them applied
     - Egress credits and eligibility, Clock and reset

Reduced sizes
~~~~~~~~~~~~~

The layout and its gate-level test run the block below full size, so the
testbench also runs at the sizes the top takes.
These tests are written for every size from 2 ports by 2 priorities up, and
passed with seed 1 at 2 x 2, 2 x 4, 4 x 2 and 16 x 8 in the second
simulator, where one of them runs as
``make test TEST=name SEED=1 PORTS=2 PRIOS=4 SIMS=second``:

* ``random_regression``, ``reset_under_traffic``, ``pfc_rx_directed``,
  ``apb_map`` and ``egr_mode_change``, which the list also runs at 2 x 2 in
  both simulators;
* ``adm_full_rate``, ``adm_bad_len_port_off``, ``rel_lane_collisions``,
  ``apb_strobes``, ``commit_all_ports``, ``reset_apb_write``,
  ``reset_apb_read``, ``pfc_xoff_latency``, ``pfc_xoff_after_xon``,
  ``pfc_xoff_after_refresh``, ``pfc_xon_owed``, ``pfc_merge_gap_refresh``
  and ``egr_reset``.

At a reduced size ``pfc_rx_directed`` also sets the enable bits of the
priorities the block does not have, which must change nothing, and
``apb_map`` checks the holes left by the missing PGs, queues, ports and
priorities and reads PORT_ENABLE and RX_MODE back after a write of ones.
``adm_bad_len_port_off`` and ``egr_mode_change`` change the port mode, so
they check the port numbers that each mode keeps at a reduced size.

The other tests stay full-size only, with ``min_ports`` 16 and
``min_prios`` 8.
``incast_8to1_lossless`` and ``incast_8to1_ghdrm`` need eight senders and a
receiver, 9 ports.
``pfc_rx_storm`` and its three one-speed parts and ``pfc_port_reenable``
pick the ports of each port mode at full size.
``apb_errors`` lists full-size addresses as mapped, and
``pfc_backpressure_random`` asks for at least 20 XOFF events, which 2 x 2
did not reach (18).
The rest name fixed ports and priorities up to port 12 and priority 7, most
with a PG, queue or port of its own for each case, and have not been
folded.

Regression runs
---------------

``make test`` builds the testbench for Verilator once for each size in the
test list and runs every line of the list in both simulators, ``JOBS`` runs
of each at a time.
The Verilator build compiles ``BUILD_JOBS`` files at a time, every
processor unless given.
The second simulator compiles each test itself, so its runs start at once
while the Verilator model builds, one thread a run and at a lower priority.
The Verilator runs follow the build of their size in list order.
The list puts the longest full-size runs first and the short reduced-size
runs last, so that a reduced-size build, which runs at a lower priority
beside the full-size one, has until the list reaches them, and its runs go
beside the longest full-size ones.
``make test SIMS=second`` runs the second simulator alone.

``PORTS`` and ``PRIOS`` select a size (either alone takes the full value of
the other), for one test or for the lines of the list at that size:

.. code-block:: text

   make test TEST=random_regression SEED=1 PORTS=2 PRIOS=2
   make test PORTS=2 PRIOS=2 SIMS=second

The full-size Verilator model is built in ``build/verilator`` and each
reduced size in its own folder (``build/verilator-2x2``), so a run at one
size keeps the model of the other.
Logs and results of a reduced-size run carry the size in their name
(``build/tests/random_regression_1_2x2.verilator.log``).
The Verilator model is compiled at -O1, with run-once code at -O0, one
object per generated file and through ccache when it is installed.
A change of one RTL line then recompiles only the few files it reaches.
``make lint`` runs its four checks as separate targets, so ``make -j``
runs them side by side.

Every precompiled header of the Verilator model includes the headers of all
classes and of the flattened design, so a change that adds a member or a
method to any testbench class, or a signal to the design, changes the
precompiled header and recompiles every object, ccache or not.

Run time
~~~~~~~~

Each run writes its wall-clock seconds to ``name_seed.sim.seconds`` and its
processor seconds (user and system) to ``name_seed.sim.cpu`` in ``tests`` of
the build folder, and the Verilator build writes
``verilator_build.seconds``.
On a shared machine the processor time is the figure to compare, because
the wall-clock time grows with the load.

The Verilator model is almost all design.
Verilator turns the testbench into 94 MB of C++ for the clocked and
combinational logic, 85 MB of run-once code (initial values, coverage
points and the settle pass) and 2.7 MB for the testbench classes.
The table counts the references to instance state in the clocked and
combinational code, which is where the design's evaluation in every clock
runs.
It is a count of code, not a profile of a run.

.. list-table:: References to instance state in the Verilator model's clocked code
   :header-rows: 1

   * - part
     - share
   * - ``slb_adm``
     - 31.3%
   * - ``slb_cnt``
     - 22.2%
   * - ``slb_egr``
     - 15.9%
   * - ``slb_csr`` (the statistic counters apart)
     - 9.3%
   * - ``slb_pfcrx``
     - 9.0%
   * - ``slb_rel``, ``slb_pfctx``, ``slb_ecn``, ``slb_qtick`` and the reset
       synchronizer
     - 5.2%
   * - the six bound checkers
     - 5.4%
   * - the nets between the testbench and ``slb_top``
     - 2.2%

Three pieces of per-clock work in the testbench were removed.
The scoreboard formatted 275 message strings in every clock, one for each
port and for each class-enable bit and time of the PFC request and one for
each response lane, whether its checks passed or not, and now formats one
only for a mismatch.
The reference model copied its counter view of all 128 PGs and queues for
the release lanes in every clock, and now copies it only in a clock with a
release.
The statistics model stepped all 347 counters through their two-clock delay
in every clock, and now steps only those with events in the last two
clocks.
Each window below was run once before and once after these changes, side by
side on the shared 8-processor machine at a load of about 55, with the
second simulator's command of ``make test`` (``SIM2_RUN``) and
``+MAX_CLOCKS`` to end the run.

.. list-table:: Processor time in the second simulator
   :header-rows: 1

   * - run
     - before
     - after
   * - ``pfc_rx_storm_50g`` seed 9, clocks 2,000 to 40,000 (the difference
       of two runs)
     - 28.9 s, 1,320 clocks a second
     - 26.8 s, 1,420 clocks a second
   * - ``incast_8to1_lossless`` seed 3, the first 20,000 clocks with the
       compile
     - 50.9 s
     - 47.4 s

Both are single runs on a loaded machine, so the difference of about 7% is
near the spread between repeats.
The statistics change was timed the same way, later and at a load of about
15 to 25: clocks 2,000 to 40,000 of ``pfc_rx_storm_50g`` took 23.4 s
without it and 22.3 s with it (1,630 and 1,710 clocks a second).
The figures of the two tables differ mostly by the load.
In one ``make -j 6 JOBS=8 lint test elab`` after all three changes, at a
load of 12 to 33, the second simulator's whole runs took these processor
times (compile included): ``pfc_rx_storm_50g`` seed 9 136 s,
``incast_8to1_lossless`` seed 3 54 s, ``ecn_ramp`` seed 1 47 s and
``pfc_qpc_speeds`` seed 1 30 s.
The Verilator model of the full size was built again after the egress
rewrite, with the options of ``make test`` at ``-j 8`` and no compiler
cache, starting at a load of 17 that rose to 65, beside a second build of
the same size for its first 22 minutes.

.. list-table:: Verilator build of the full size, options of ``make test``
   :header-rows: 1

   * - step
     - wall-clock time
   * - elaboration
     - 8 s
   * - conversion to C++ (445 files, 161 MB)
     - 293 s
   * - C++ compile
     - 1,655 s
   * - whole build
     - 1,973 s

Its processor time was 2,514 s (user and system), of which Verilator's own
conversion took 265 s, mostly on one thread.
The conversion therefore sets a floor of about five minutes under every
build of the full size, however many compiles run at once.
At two compiles at a time the compile alone needs at least half of its
2,250 s of processor time, so ``BUILD_JOBS`` in the Makefile gives the
build every processor (``nproc``), whatever ``JOBS`` is.
Before it did, ``make test TEST=name SEED=n`` compiled the model two files
at a time, as ``JOBS`` is 2 unless given.

The same build ran ``pfc_rx_storm_50g`` seed 9 to clock 2,000 and to
clock 20,000 (``+MAX_CLOCKS``), side by side at a load of about 42.
The difference, 18,000 clocks, took 47.1 s of processor time (382 clocks a
second) and 55.8 s of wall-clock time (323 clocks a second).
The last figure from an idle machine is that of ``.ci/run`` in the README,
653 s for the whole Verilator run of ``pfc_rx_storm_50g``, about 500 clocks
a second, on the RTL before the egress rewrite.

The build with ``--threads 4`` that ran beside it took 338 s to convert,
and the kernel's out-of-memory killer stopped it 22 minutes in, with the
machine's 24 GiB full.
Each conversion of the full size holds 2 GB and each compile of a large
file up to 460 MB, so two full-size builds at ``-j 8`` do not fit beside
the rest of a shared machine's work.
The threaded model of the full size therefore has no figure yet.
The other levers named for the run, the C++ optimisation levels
(``OPT_FAST``, ``OPT_GLOBAL``), Verilator's ``-O3`` and
``--x-assign fast``, and ``--output-groups``, were not built or timed, so
the Makefile keeps its options for them.

The test runner lowers the priority of a reduced-size build even when no
full-size build runs beside it.
In ``make test TEST=random_regression SEED=1 PORTS=2 PRIOS=2`` at a load of
about 43, the build of the 2 x 2 model took 845 s, of which about the first ten
minutes were spent at the lower priority, before it was raised by hand to
the normal one, and the whole command took 857 s.

The egress model (``slb_egress_model``) also repeats per-clock work over all
128 queues: it allocates four arrays of 128 entries in every clock, copies
every queue's pending returns and storm flags, and steps every queue's
timer and watchdog whether or not anything changed.

Coverage
--------

``make coverage`` measures the line and branch coverage of the design and
the cover points of the test plan in Verilator, over every run of the test
list.
The regression's Verilator model is built with line and user coverage
(``VL_COVERAGE`` in the Makefile), because that was measured to cost the
regression little (table below), so every ``make test`` collects it.
``dv/coverage/slb_coverage.vlt`` turns the line and branch points of
``dv/`` off, so that only the design is counted, and leaves the testbench's
covergroups in place.
Each run writes its own data file, ``name_seed.verilator.coverage.dat``, to
``tests`` in the build folder, with the size after the seed for a
reduced-size run (``name_seed_2x2.verilator.coverage.dat``).
The report counts a line or branch of the design once over every instance
and every size, so a reduced-size run adds to the same points.
``make coverage`` runs the Verilator half of the regression and then
``dv/coverage/report.py``, and ``make coverage-report`` runs the report
alone on the data that ``make test`` left.

.. list-table:: Cost of coverage, measured on a shared 8-core machine
   :header-rows: 1

   * - step
     - without coverage
     - with coverage
   * - cold build of the Verilator model, processor time
     - 2,109 s
     - 2,163 s
   * - ``incast_8to1_lossless`` seed 3, processor time
     - 324 s
     - 274 s
   * - ``egr_credit`` seed 1, processor time
     - 232 s
     - 186 s
   * - ``random_regression`` seed 1, processor time
     - 57 s
     - 45 s

The two builds ran without ccache, partly side by side, and each test ran
in both builds at the same time, so that both saw the same load.
The machine was shared with other jobs at a load of about 30 to 40, and an
earlier run of each test, one after the other, took 285, 195 and 43 s
without coverage and 214, 127 and 41 s with it.
The load moved a run's processor time by up to half between repeats, and
no run with coverage was slower than its pair, so the cost of coverage is
below what this machine can resolve.
The build with coverage allocates about 20 MB more memory a run.
Both builds contain the covergroup of the test plan, so its own cost is
not in these figures.

The report merges the data files with ``verilator_coverage`` and counts
Verilator's own points in ``rtl/``.
A line point is a block of statements, so each arm of an ``if`` or a
``case`` and each ``always`` body is one point, and a branch point is one
arm of an ``if`` or of a ``?:`` operator.
A continuous assignment has no line point, only the branch points of its
``?:`` operators.
A point of a module with several instances counts once, and is hit when any
instance hits it.
The report prints the line and branch figures of every file, lowest first,
and of the whole design, every exclusion with its reason, and every cover
point as hit or missed.
It lists every uncovered point by file, line and column, and writes the
merged data and an annotated copy of the RTL to ``coverage`` in the build
folder.
It fails when a run of the list left no data file, when the line or the
branch figure of the whole design is below 90%, when a cover point was
missed, and when an exclusion does not name exactly one line.

Exclusions are listed in ``dv/coverage/exclude.txt``, one a line: the file,
the exact text of the line and the reason, separated by tabs.
Only code that the design cannot reach is excluded, never code that the
tests merely miss.
The text is matched rather than the line number, so that an exclusion
follows its line when the file is edited and fails once the line is gone.
The file excludes the constant functions of ``slb_csa.v``, ``slb_sum.v``
and ``slb_adm_resolve.v``, which compute localparams and generate
conditions and are run only at elaboration.

The cover points are the covergroup of ``slb_plan_coverage``
(``dv/env/slb_plan_coverage.sv``), which the scoreboard samples in every
clock, once with the inputs and the model state at the start of the clock
and once after the model has stepped it.
They read the top-level ports and the reference model's state, never the
design's internal signals.
Each point is a condition that the test plan names.

.. list-table:: Cover points
   :header-rows: 1

   * - point and bins
     - condition
     - aimed at by
   * - ``three_admissions_and_release_one_pg``
     - three admissions of one PG and a release of the same PG in one
       clock, whose responses 4 clocks later charge both the minimum and
       the shared pool
     - ``adm_min_shared_boundary``
   * - ``commit_in_burst``
     - a COMMIT write completing in a clock with three admissions, with
       three admissions in the clock before and the clock after
     - ``commit_mid_burst``
   * - ``three_releases_later_lane_underflow``
     - three releases of one PG in one clock, whose responses 6 clocks
       later show an underflow on lane 1 or 2 and none on lane 0
     - ``rel_drain_underflow``
   * - ``reset_under_traffic``
     - ``rst_n`` asserted after a ready clock with admissions and releases
     - ``reset_under_traffic``
   * - ``first_ready_clock``
     - an admission, a release and an APB transfer in the first clock with
       ``ready`` high
     - ``reset_under_traffic``
   * - ``reset_in_apb_transfer``: six bins, a write or a read in its setup,
       first access or second access clock
     - ``rst_n`` asserted in that clock of the transfer
     - ``reset_apb_write``, ``reset_apb_read``
   * - ``pfc_time_on_disabled_class``
     - an accepted PFC frame with a nonzero time on a class whose enable
       bit is clear
     - ``pfc_rx_directed``
   * - ``zero_time_before_expiry``: ``two_before``, ``one_before``,
       ``at_expiry``, ``one_after``
     - a time of zero acting on a running timer two or one clocks before
       the clock in which the timer would expire, in that clock, or one
       clock after the expiry
     - ``pfc_rx_directed``
   * - ``new_time_before_expiry``: ``one_before``, ``at_expiry``
     - a nonzero time acting one clock before the expiry, or in the expiry
       clock
     - ``pfc_rx_directed``
   * - ``time_1_load_phase``: ``at_400g_phase_089_to_092``,
       ``at_50g_phase_0985_up``
     - a time of 1 loaded at a phase of 0.89 to 0.92 in 2 x 400G, and at
       0.985 or above in 16 x 50G (DR-1)
     - ``pfc_rx_storm``
   * - ``full_pause_to_expiry``: ``at_50g``, ``at_100g``, ``at_400g``
     - a time of 65,535 loaded in that port mode and run to its expiry
       without a later load
     - ``pfc_rx_storm``
   * - ``storm_with_headroom``: ``recovery_mode``, ``drop_mode``
     - a watchdog storm in a clock in which some PG holds headroom or
       global headroom cells in the committed state
     - ``egr_watchdog``
   * - ``three_63_cell_releases_at_threshold``
     - three 63-cell transmitted releases to one eligible queue in one
       clock, with its reserved credit left exactly at RsvThreshold (DR-4)
     - ``egr_credit``
   * - ``xoff_inside_gap``: ``after_xon_frame``, ``after_xoff_frame``
     - a valid request while the port's gap counter is not zero, after a
       frame with only XON classes or after one with an XOFF class (DR-2)
     - ``pfc_xoff_after_xon``, ``pfc_xoff_after_refresh``
   * - ``flush_on_disabled_port``: ``by_port_enable``, ``by_mode_100g``,
       ``by_mode_400g``
     - a flush bit of a port disabled by PORT_ENABLE, by 8 x 100G or by
       2 x 400G (DR-6)
     - ``egr_mode_change``, ``adm_bad_len_port_off``

Planted faults
--------------

``dv/mutants/table.tsv`` holds the deliberate test bugs, one a row: file,
line, old text, new text and the test that must catch it.
Rows are drawn by ``dv/mutants/draw.py``, and a fault found outside a draw
is appended by hand in the same form.
``make mutants`` (``dv/mutants/run.sh``) runs in the second simulator,
which compiles a copy in seconds, so no copy needs a model build of its own.
It first runs each catching test on an unmutated copy of the design.
It then applies each row to its own copy of ``rtl/``, checks that the copy
compiles, and runs the row's test, ``JOBS`` rows at a time.
``.ci/run`` starts it beside the regression at a lower priority.

A row is killed when its test fails after it has started, including by
the cycle watchdog, and survives when the test passes.
A run that ends before the test prints its start line is not decided.
When the row's text is no longer on its line but is on exactly one line of
the file, the row runs there and the report gives the new line.
When it is on several, and on as many as in the file at the commit that
added the row, the row runs on the one of the same rank among them.
Otherwise the row is reported as line gone.
A line gone, a build error, a wall-clock time-out of a build or a test, a
catching test that fails on the unmutated copy and a survivor that is not
waived each fail ``make mutants``.
A build that times out is reported as such and never as a build error,
because only a row that does not build may leave the table.
The table is never edited by the runner, and at most two rows may be waived
without a proof.
A waived row with a harness in ``formal/equiv/`` is a proved equivalent and
does not count against that limit.

A survivor that no test can catch is proved equivalent with eqy.
``make mutant-equiv ID=row`` (``formal/mutant_equiv.sh``) applies the row to
a copy of ``rtl/`` and compares it with the design, using the harness and
matching rules in ``formal/equiv/row.eqy``.
It passes only when eqy proves every partition, and a failed, undecided or
timed-out proof fails the target.

Row m004 (``rtl/slb_csr.v``, ``if (wr_wm_clear) begin`` to ``if (1'b1)
begin``) lets the watermark-clear kind and index registers load on every
clock instead of only with a clear.
Its harness, ``formal/equiv/slb_wm_clear_equiv.v``, holds ``slb_csr`` with
its bank, ECN and statistics blocks and ``slb_cnt`` at 2 ports and
2 priorities, wired as in ``slb_top``.
Every other input of the two units is a free input of the harness, the
statistics sources and the receive and egress events and status among them.
Every output of both units except the clear bus between them is compared,
including the APB read data and the receive, credit and watchdog settings.
Nets are matched by name, except the clear strobe, kind and index and their
decodes in the counter file, which stay inside their partitions so that
each use of the kind and index is seen with the strobe that qualifies it.

The proof was last run with ``make mutant-equiv ID=m004 JOBS=4`` on the
design with the statistics block.
The row's text has moved since it was drawn, and the script found it on
line 846 of ``rtl/slb_csr.v`` instead of line 649.
Every one of the 18,252 partitions was proved, in 19 minutes of wall-clock
time with 4 jobs on a shared machine.
Induction was allowed 5 steps and closed at 1 on all but two partitions,
the global-headroom and buffer-total watermarks, which hold the clear
registers and closed at 2.
The 12 other partitions that hold the clear registers closed at 1.

.. list-table:: Equivalence proofs
   :header-rows: 1

   * - row
     - method
     - depth
     - result
     - make target
   * - m004
     - eqy, SAT temporal induction on each of 18,252 partitions
     - at most 5 steps, every partition closed at 1 or 2
     - equivalent, all 18,252 partitions proved
     - ``make mutant-equiv ID=m004``
   * - m042
     - eqy, SAT temporal induction on each of 16,541 partitions
     - at most 5 steps, every partition closed at 1 or 2
     - equivalent, all 16,541 partitions proved
     - ``make mutant-equiv ID=m042``
   * - m051
     - eqy, SAT temporal induction on ``slb_egr_queue`` alone, with its
       combinational nets unmatched
     - at most 5 steps
     - equivalent, every partition proved
     - ``make mutant-equiv ID=m051``

Row m051 (``rtl/slb_egr_queue.v``, the carry into S - B + RET) forms the
room of the borrow one cell low.
The room only decides whether the next borrow is clamped to S, and a want
of exactly the room gives S either way.
That holds only when the kept borrow, the want and the room come from the
same registers, so ``formal/equiv/m051.eqy`` leaves the queue's
combinational nets unmatched and every partition runs from the queue's
registers and ports to its registers and ports.
With the nets matched by name, eqy found the borrow partition different
for values of the room that no register state gives.
The proof took 3 minutes with 4 jobs.

Two faults that are not equivalent were run through the same flow as
negative controls, to show that the harness and matching rules expose a
misused clear register.
Each was added as a row to the mutant table of its own copy of the
repository and run there with ``make mutant-equiv JOBS=2``, and neither is
kept in the project's table.

.. list-table:: Negative controls for m004
   :header-rows: 1

   * - change on ``rtl/slb_csr.v``
     - effect
     - result
   * - ``if (wr_wm_clear) begin`` to ``if (!wr_wm_clear) begin``
     - a clear uses the kind and index of the last write that was not a
       clear
     - not proved, 18,238 of 18,252 partitions proved, the 14 that hold
       the clear registers undecided after 5 steps
   * - ``wm_clr_valid_q <= wr_wm_clear;`` to
       ``wm_clr_valid_q <= wr_fire;``
     - every completed APB write clears a watermark
     - not proved, 18,238 of 18,252 partitions proved, the 14 that hold
       the clear registers undecided after 5 steps

The two control runs took 35 minutes each, side by side.

Note that the SAT strategy of eqy reports a difference in these 14
partitions as undecided and never as a failing trace.
Its initial-state options contradict each other on the registers inside a
partition, so the base case holds for want of any initial state and only the
induction step decides.
The first clocks after the initial state are therefore not checked by eqy.
Row m004 leaves the reset values of the clear registers unchanged, so the
two designs agree in those clocks.
A bounded check from reset over 6 clocks, run by hand with the ``sat``
command of Yosys on the partition of the PG 0 clear, found no difference
for m004 and a failing trace for each control.

Row m042 (``rtl/slb_pfcrx.v``, ``pfcrx_evt_port_f2 <= pfcrx_end_f1 ?
pfcrx_port_end_f1 : {PORT_W{1'b0}};`` with ``{PORT_W{1'b1}}`` in place of
``{PORT_W{1'b0}}``) loads the receive event port with the last port instead
of port 0 in every clock in which no frame ends.
The port leaves the parser beside the event strobe, and its only reader in
``slb_top`` is the register block, which passes it to the statistics block.
Inside the parser the same register selects the port whose pause timers a
frame loads.
Its harness, ``formal/equiv/slb_evt_port_equiv.v``, holds ``slb_pfcrx`` and
``slb_csr`` with its bank, ECN and statistics blocks at 2 ports and
2 priorities, wired as in ``slb_top``.
Every other input of the two units is a free input of the harness, the MAC
Control stream, the quantum tick and the counter file's values among them.
Every output of both units except the event port is compared, including the
pause vector, the event strobe, reason and PAUSE flag, the receive settings,
the interrupt and the APB read data.
Nets are matched by name, except the following, which stay inside their
partitions: the event port and its copies in the register and statistics
blocks, its decodes (the port select of the timer load and the port hit of
the statistics), the statistics copy of the strobe with the accept and
reject terms made from it, and the accepted-frame strobe and per-priority
load vector of the parser.
The event strobe is itself compared, so every name it passes through is
marked sticky in ``formal/equiv/m042.eqy``, and the partition that drives it
is merged with every partition that reads it.
Each use of the port is then seen in one partition together with the frame
end that loaded it.

The proof was last run with ``make mutant-equiv ID=m042 JOBS=4`` on the
current design, with the row's text still on line 277.
Every one of the 16,541 partitions was proved, in 21 minutes of wall-clock
time with 4 jobs on a shared machine, of which 8 went to partitioning.
Induction was allowed 5 steps and closed at 1 on all but two partitions,
which closed at 2.
These are the event strobe, merged with the statistics increments and the
reject interrupt that read it, and the load phase of the pause timers.
The four partitions of the timer load (``pfcrx_load_f2``), which also hold
the port register, closed at 1.

Two faults that are not equivalent were run through the same flow as
negative controls for m042, each in its own copy of the repository with
``make mutant-equiv JOBS=2``, and neither is kept in the project.
The first was added as a row to the copy's mutant table.
The second is row m042 itself, run on a copy whose statistics block counts
accepted frames without the event strobe, so that the port is read while
the strobe is low.

.. list-table:: Negative controls for m042
   :header-rows: 1

   * - change
     - effect
     - result
   * - row on ``rtl/slb_pfcrx.v`` line 277, ``pfcrx_end_f1 ?
       pfcrx_port_end_f1`` to ``pfcrx_end_f1 ? {PORT_W{1'b1}}``
     - every frame loads the pause timers and counts in the statistics of
       the last port
     - not proved, 16,535 of 16,540 partitions proved, the 5 that hold the
       port register undecided after 5 steps
   * - row m042 on a copy whose ``rtl/slb_csr_stat.v`` line 212 reads
       ``wire evt_rx_accept = evt_rx_reason_q == RX_REASON_NONE;``
     - the statistics count an accepted frame on the event port in every
       clock, strobe or not
     - not proved, 16,541 of 16,545 partitions proved, the 4 that count
       accepted PFC and PAUSE frames per port undecided after 5 steps

The two control runs took 27 minutes each, side by side.

As for m004, the first clocks after the initial state are not checked by
eqy, and row m042 leaves the reset value of the port register unchanged.
A bounded check from reset over 8 clocks, run by hand with the ``sat``
command of Yosys on every partition that holds the port register, found no
difference for m042 and a failing trace for each control, in the
partitions that eqy left undecided.

Incast test
-----------

``incast_8to1_lossless`` is the test of the headroom and XOFF targets.
Ingress ports 0 to 7 each send priority 3 packets of 4 to 36 cells, drawn
at random, to egress port 12 and traffic class 3, in 16 x 50G mode.
A 50G port carries 50e9 / (8 x 256) cells a second, which is 625 / 12288
cells per 480 MHz clock.
Each sender adds 625 to a credit every clock and presents its next packet
when the credit reaches 12,288 times its length, so it runs at exactly
50G.
More than three packets ready in one clock wait for the next, oldest first.
The egress side keeps the admitted packets in admission order and
releases the head packet when its own 50G credit covers it.

Each ingress port has a link partner that sees the frames its MAC model
takes, 480 clocks (1 us) after the take.
This response time stands for the frame on the wire, the partner's decode
and reaction, and its own data already on the wire toward the block.
A priority 3 time T stops the sender for T quanta of 3072 / 625 clocks
(512 bit times at 50G), and a time of zero resumes it.
A stopped sender starts no packet, but finishes the packet it has started.

Each MAC model holds ``pfc_req_ready`` low while it finishes the data frame
already on the wire, as a MAC does before it sends a PFC frame.
The largest data frame of the test is 36 cells of 256 bytes, a 9,216-byte
frame, which with its preamble and inter-frame gap takes 73,888 bit times,
or 710 clocks at 50G.
From the first clock of a request the model waits 1 to 710 clocks, drawn at
random with the full 710 drawn one time in four, and then takes the frame.

.. list-table:: Incast settings
   :header-rows: 1

   * - setting
     - value
   * - MinLimit, XoffThreshold, XonThreshold
     - 8, 48 and 32 cells
   * - alpha, service pool 0
     - 1/8, 1,024 cells
   * - HeadroomLimit
     - 133 cells
   * - GlobalHeadroomSize
     - 64 cells
   * - PauseTime, MinGap
     - 600 quanta (2,950 clocks), 64 clocks

HeadroomLimit is sized from the response time.
After the admission that raises XOFF, a sender goes on for the XOFF
budget of 6 clocks, the MAC's wait of up to 710 clocks and the 480 clocks of
response, which is ceil(625 / 12288 x 1196) = 61 cells, and then finishes
the packet it has started, at most 36 cells.
The packet that raised XOFF by entering headroom can also be 36 cells, so
the limit is 61 + 36 + 36 = 133 cells.
A refresh is requested 300 quanta (1,475 clocks) after a frame, can wait
710 clocks for the wire and reaches the partner 480 clocks later, inside
the 2,950 clocks of the pause.

The test passes only when no packet of the eight PGs is dropped (counted
from the responses), every entry of the scoreboard's XOFF latency log is
at most 6 clocks, the scoreboard counted no error, and every counter reads
zero after the drain.
It also fails when no request waited for the wire or a wait was longer
than 710 clocks.
It prints, for each PG, the headroom watermark read from PG_HDRM_WM, the
packets admitted and dropped and the frames taken, then the GHDRM_USED_WM
watermark, the longest wait for the wire and the worst XOFF latency.

Global headroom configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``incast_8to1_ghdrm`` runs the same senders, partners, MAC models and
egress with other thresholds, so that the level compare raises XOFF and the
global headroom pool takes part of the burst.
An admission that takes a PG's level to XoffThreshold raises its own event
in the clock it commits, so the level compare can be first only when a
commit lowers XoffThreshold below a level the PG already holds.
The test therefore starts under a set that no PG reaches, and commits a
second set once the level of every PG is at least 24 cells.

.. list-table:: Global headroom settings
   :header-rows: 1

   * - setting
     - first set
     - second set
   * - XoffThreshold, XonThreshold
     - 4,000 and 12 cells
     - 24 and 12 cells
   * - alpha
     - 8
     - 1/16
   * - MinLimit, HeadroomLimit
     - 8 and 16 cells
     - 8 and 16 cells
   * - GlobalHeadroomSize
     - 936 cells
     - 936 cells

A PG needs 133 cells of headroom in the worst case, as above, and holds 16
of them itself, so the global pool is sized 8 x (133 - 16) = 936 cells and
no lossless drop can occur even when all eight PGs need it at once.
At alpha 1/16 a PG's shared count stops at a sixteenth of the pool's free
cells, so the cells in flight after the XOFF soon pass the PG's own 16
cells of headroom and go to the global pool.

Beyond the checks of ``incast_8to1_lossless``, the test fails unless the
commit happened before any PG reached headroom, the first XOFF of each of
the eight PGs in the scoreboard's latency log came from the level compare,
at least one admission was charged to global headroom, and the
GHDRM_USED_WM watermark read over APB is above zero.
It prints the level of each PG at the commit and the clock, trigger and
latency of its first XOFF.

PFC frame capture
~~~~~~~~~~~~~~~~~

``slb_pfc_capture`` (``dv/env/slb_pfc_capture.sv``) writes every frame
that a MAC model takes, on any port, as the IEEE 802.1Qbb frame the MAC
would send.
The frame has destination 01-80-C2-00-00-01, source 02-00-00-00-00-*p*
for port *p*, EtherType 0x8808, opcode 0x0101, the class-enable vector in
the low byte of its 16-bit field and the eight times, padded with zeros to
60 bytes.
It is written to the hex dump named by ``+PFC_CAPTURE=path``, in the text
format of text2pcap, stamped at one microsecond per clock so that the
stamp gives back the clock number.
The same class writes ``path.expected``, one line per frame (clock, port,
vector and times) wherever the reference model predicted a valid request
and the MAC model drove ``pfc_req_ready``.

``dv/scripts/pfc_capture_check.py`` converts the dump with text2pcap,
decodes the pcap with Scapy (``scapy.contrib.mac_control``) and compares
every frame with the expected list: count, order, clock, port, length,
destination, EtherType, opcode, vector and times.
It then decodes the same pcap with tshark (``macc.*`` fields) and compares
again.
It fails on any mismatch, on an empty list and when text2pcap, tshark or
Scapy is missing.

The tests of the receive side extend ``slb_egr_base_test``, which adds
register writes for the receive modes, credits and watchdog, frames sent
on an idle stream with the clock of their last beat, the check of the
design's ``egr_eligible`` at a clock, and a tracker that measures every
pause end on the design's vector against the ideal time.

``pfc_rx_storm`` writes the frames that the monitor saw taken, in the same
hex dump format, with its own reading of each (clock, port, opcode, vector
and times) in ``path.expected``.
``dv/scripts/pfc_rx_check.py`` decodes the dump with Scapy and tshark and
fails unless both read every frame as the test did.
The frames come from ``dv/tests/cases/pfc_rx_storm_frames.hex``, which
``dv/scripts/gen_pfc_rx_frames.py`` generates with Scapy (seed 9, 600
frames); the file says so in its first line.

A test with a script ``dv/post_checks/<name>.sh`` gets ``+PFC_CAPTURE``
from ``dv/run_tests.sh``, and the script runs on the capture after the
simulation has passed.
The test passes only when both pass.
Captures and their pcaps are written to ``tests`` in the build folder.

Bound checkers
--------------

``dv/checkers/slb_binds.sv`` binds six checker modules into ``slb_top`` and
``slb_cnt_step_checker`` into ``slb_cnt``, so they run in every test and in
both simulators.
They read the top-level ports and the internal buses of the
microarchitecture (``adm_cm_*``, ``rel_cm_*``, ``cnt_*``, ``cfg_*`` and the PG
state of PFC transmit), and keep their own accumulators and gap counters.
Their properties use only ``|->``, ``|=>``, ``##N``, ``$past`` and
``disable iff``, because Verilator accepts ``or``, ``within`` and ``[->N]``
in sequences without checking them.
Verilator also skips a property whose antecedent spans two clocks and whose
``|=>`` consequent contains ``||``, so ``a_xoff_latency`` is written with
``$past``.
The commit buses of clock *c* are compared with C(*c* + 1).
``slb_pfcrx_checker`` also reads the timer registers inside ``u_pfcrx``.
It compares the timers with registered copies of their
previous clock rather than with ``$past``, because in Verilator ``$past`` of
the timer count returned its value of two clocks before.
Rules that also hold in reset start at the second clock edge, because the
first edge samples the block before its asynchronous reset has acted.
A failed property stops Verilator and makes the second simulator exit with
an error, so the test fails in either simulator.

.. list-table::
   :header-rows: 1

   * - checker
     - properties
     - rule
   * - ``slb_cnt_checker``
     - ``a_total_balance``, ``a_pg_sum_balance``, ``a_pool_sum_balance``,
       ``a_ghdrm_sum``, ``a_queue_balance``
     - cells admitted less cells released equals the buffer total, the sum
       of every PG's M, S, H and G, and the pool uses plus GU plus every
       PG's M and H; GU equals the sum of every G; the queue depths sum to
       the cells queued less the cells dequeued
   * -
     - ``a_pg_min_update`` to ``a_total_update``, ``a_no_wrap``
     - every counter in C(*c* + 1) is its value in C(*c*) plus the commit
       buses of *c*, and no counter leaves 0 to 65,535
   * -
     - ``a_pg_level``, ``a_rel_parts``, ``a_adm_cells``
     - the level counter is S + H + G, a release drains at most 63 cells,
       and an admission commits at least one cell
   * -
     - ``a_pool_split``, ``a_queue_total``, ``a_level_rise``
     - each pool's use is the shared count of the PGs that follow it, the
       queue depths sum to the buffer total until a release underflows, and
       a level rises only in the clock after an admission commit of its PG
   * -
     - ``a_commit_lane``, ``a_commit_resolved``, ``a_commit_pool``
     - an admission commit carries the PG and queue that resolved on its
       lane a clock before, and a shared charge the pool that its busy PG
       follows
   * - ``slb_cnt_step_checker``
     - ``a_cnt_step``
     - every counter of ``slb_cnt`` takes its value of the clock before plus
       the plain adds of the lanes that hit it, the level and the total by
       the ``rel_cm_level`` and ``rel_cm_total`` fields of the release lanes
   * - ``slb_pfctx_checker``
     - ``a_pg_state``, ``a_pg_owed``
     - XOFF and XON-owed follow the state rules of PFC transmit from the
       committed levels, the active thresholds, the events and the frames
       taken
   * -
     - ``a_xon_level``
     - an XON bit at *c* + 1 implies a level in C(*c* + 1) at or below the
       XonThreshold of *c*
   * -
     - ``a_lossy_absent``, ``a_headroom_lossless``
     - no lossy PG is in a request or charged to headroom
   * -
     - ``a_event_headroom``, ``a_event_charge``
     - every headroom charge raises an event, and every event comes with a
       shared or headroom charge
   * -
     - ``a_xoff_latency``
     - an event on a PG in XON is in the request two clocks later (*t* + 5),
       unless the PG has left XOFF by then
   * -
     - ``a_xoff_rise``
     - a PG that goes from XON to XOFF on an enabled port is in the request
       of the next clock with the PauseTime of the clock before, unless it
       has left XOFF again
   * -
     - ``a_ready_low``, ``a_port_enabled``, ``a_port_mode``,
       ``a_idle_zero``, ``a_valid_vector``, ``a_time_unset``,
       ``a_time_pause``, ``a_xoff_state``, ``a_xon_state``
     - no request while ``ready`` is low or on a port that was disabled,
       zero vector and times without valid, a nonzero vector with valid,
       times only on enabled classes, PauseTime on XOFF classes, XOFF bits
       only for PGs in XOFF and XON bits only for owed XONs
   * -
     - ``a_gap``
     - a request without an XOFF bit only when the checker's own gap
       counter is zero
   * - ``slb_pfcrx_checker``
     - ``a_tready``, ``a_evt_after_last``, ``a_evt_origin``,
       ``a_evt_port``, ``a_evt_reason``, ``a_evt_pause``
     - ``rx_tready`` equals ``ready``, and exactly one frame event follows
       each last beat, with the port of the first beat and the reject
       reason and PAUSE flag of the checks in order, from the checker's own
       copy of bytes 0 to 33
   * -
     - ``a_load``
     - the timers loaded at *a* are the enabled classes of an accepted PFC
       frame, or every class of an accepted PAUSE frame, on its port
   * -
     - ``a_paused``
     - a queue is paused while its run flag is set and the yields since the
       load, plus φ(*c*) less φ(*a*), are below its time
   * -
     - ``a_paused_runs``, ``a_count_range``, ``a_rise_by_load``,
       ``a_count_step``, ``a_expiry_stops``
     - a paused timer runs, a running count stays within -3 to 65,535, a
       pause starts only after a load, a paused timer subtracts the yield
       and keeps its start phase, and an expiry clears the run flag
   * - ``slb_port_checker``
     - ``a_pready_access``, ``a_pready_ready``, ``a_first_access_waits``,
       ``a_second_access_ends``, ``a_completion_known``
     - ``pready`` only in an access phase and never while ``ready`` is low,
       exactly one wait state, known ``pslverr`` and read data at completion
   * -
     - ``a_adm_answered``, ``a_adm_origin``, ``a_rel_answered``,
       ``a_rel_origin``
     - every admission and release taken while ``ready`` is high is answered
       exactly 4 and 6 clocks later, and no response appears otherwise
   * - ``slb_spec_checker``
     - ``a_adm_slot``, ``a_rel_slot``, ``a_counter_read``, ``a_adm_view``,
       ``a_xon_level``, ``a_xoff_request``, ``a_pfc_state_read`` and their
       ``_sva`` forms
     - response slots, counter reads, the admission view, the XON level and
       the XOFF request read from the ports alone, and PFC_STATE reads equal
       to the XOFF states of the state rules; the whole-top formal tasks that
       used them were replaced by the unit harnesses of Formal proofs

Formal proofs
-------------

The invariants of the block are proved in SymbiYosys on unit harnesses at
2 ports by 2 priorities (``NUM_PORTS=2``, ``NUM_PRIOS=2``), each harness
holding the smallest part of the design that the invariant needs.
``make formal`` (``formal/run.sh``) runs the tasks of
``formal/slb_props.sby``, ``JOBS`` at a time, and fails unless every task
ends in PASS, so a failed, undecided or timed-out proof fails it.
Each task stops after 1,500 seconds of wall-clock time.
A task whose name ends in ``_step`` states one clock of an arithmetic
update against plain adds and is proved by ``formal/dprove.sh`` instead of
SymbiYosys.
That script builds the task's model with the same Yosys steps that
SymbiYosys uses for its ABC engines and runs ABC's ``dprove`` on it, which
merges the equal bits of the two sides by fraiging before its induction.
Only ``Networks are equivalent`` counts as a pass, and a task that asserts
nothing is an error.
Yosys reads the harnesses through ``read_slang``, so every property is an
immediate assertion or a clocked ``assert property`` of one expression over
the design and the harness's own registers.
The concurrent form of each property is bound into ``slb_top`` (the step
lemma into ``slb_cnt``) by ``dv/checkers/slb_binds.sv`` and runs in every test in both simulators (see
Bound checkers).

Every harness holds ``rst_n`` low in its first clock only, and lets
``ready`` rise at any clock and then stay high, as the reset synchronizer
drives it.
The configuration inputs (thresholds, limits, alpha, lossless flags, pool
sizes, pool assignments, port enables, pause time, gap and watchdog
settings) are free in every clock, so commits, pool changes and port enables
under traffic are covered.

.. list-table:: Harnesses
   :header-rows: 1

   * - task
     - harness
     - design under proof
     - free inputs
   * - ``adm``
     - ``formal/slb_adm_harness.sv``
     - ``slb_adm`` and the modules it instantiates
     - admission lanes, configuration, counter-file outputs, release commit
       and resolve buses
   * - ``cons_step``, ``cons``, ``cons_sum``
     - ``formal/slb_cons_harness.sv``
     - ``slb_cnt`` (``cons`` and ``cons_sum`` with its counter update cut,
       see below)
     - admission and release commit buses, pool assignments, watermark
       clears
   * - ``rel``
     - ``formal/slb_rel_harness.sv``
     - ``slb_rel`` and ``slb_cnt``
     - release lanes with ECT and discard flags, admission commit and
       resolve buses, pool assignments, watermark clears
   * - ``pfctx``
     - ``formal/slb_pfctx_harness.sv``
     - ``slb_pfctx``
     - admission commit bus with its event bits, levels and headroom
       counts, configuration, quantum yield, ``pfc_req_ready``
   * - ``egr``
     - ``formal/slb_egr_harness.sv``
     - ``slb_egr`` and the modules it instantiates
     - release lanes with discard flags, credit-return lanes, paused
       vector, queue depths, configuration

Conservation is split between the ``adm``, ``cons_step``, ``cons``,
``cons_sum`` and ``rel`` tasks.
Each harness assumes of the units it leaves out exactly what another task
proves of them, as the table below gives, so the three together hold for
``slb_adm``, ``slb_rel`` and ``slb_cnt`` connected as in ``slb_top``.

.. list-table:: Assumptions and where each is proved
   :header-rows: 1

   * - harness
     - assumption
     - reason it holds
   * - every
     - reset in the first clock only, ``ready`` stays high once risen
     - the reset synchronizer of ``slb_top``
   * - ``adm``
     - a PG changes its service pool only after a clock in which
       ``pg_busy`` was low for it
     - ``slb_cnt`` loads the pool only under ``!adm_pg_busy``
   * - ``cons``, ``rel``
     - an admission commit in A4 carries the PG and queue that resolved on
       its lane in A3 and 1 to 63 cells, a shared charge carries the pool of
       its PG with the PG busy, and a PG resolving in A3 was busy in that
       clock and the two before
     - ``a_adm_commit`` and ``a_busy_span`` of the ``adm`` task
   * - ``cons``, ``cons_sum``
     - a release lane's total is its four parts and its level its shared,
       headroom and global parts, and shared cells leave the pool of their
       PG from a PG whose shared count is not zero
     - ``a_rel_commit`` of the ``rel`` task
   * - ``cons``, ``cons_sum``
     - every counter of the file takes, in every clock out of reset, its
       value plus the plain adds of its lanes (``a_cnt_step``)
     - the ``cons_step`` task, which proves it from every state
   * - ``cons_sum``
     - every counter of the file equals its reference counter
     - ``a_pg_counters`` to ``a_global_counters`` of the ``cons`` task
   * - ``pfctx``
     - a PG's level is at least its headroom and global-headroom counts, and
       rises only in the clock after an admission commit of the PG to
       shared, headroom or global headroom
     - ``a_pg_level`` of the ``cons_sum`` task and ``a_level_rise`` of the
       ``rel`` task
   * - ``pfctx``
     - PauseTime is 2 or more
     - a rule of the specification for firmware (PFC transmit)
   * - ``egr``
     - R changes only at a clock after one with every port disabled, and
       S of a port only after a clock with that port disabled
     - a rule of the specification for firmware (Egress credits and
       eligibility)

The ``cons`` and ``cons_sum`` tasks cut the update of the counter file.
Their scripts make the next-value nets of every counter of ``slb_cnt``
(``min_c1`` to ``level_c1`` of each PG, ``depth_c1``, ``used_c1``,
``cnt_ghdrm_used_c1`` and ``cnt_total_c1``) free inputs with Yosys's
``cutpoint``, and the harness assumes ``a_cnt_step`` in their place.
Because ``cons_step`` proves ``a_cnt_step`` for every state of the file, the
cut design has exactly the behaviour of the whole one, and the induction of
``cons`` never meets the byte-split adders.
The pool registers, the reset and the watermarks are not cut.

Nothing else is cut: releases may underflow, name other queues and carry
any ECT and discard flags, MAC backpressure is free, and credit returns may
come in any amount, including returns past zero and consumptions past the
credit.

.. list-table:: Properties
   :header-rows: 1

   * - task, assertion
     - property
     - SVA form in the testbench
   * - ``adm``, ``a_adm_commit``, ``a_busy_span``
     - an admission commit carries the PG and queue of the same lane's A3
       request and 1 to 63 cells, a shared charge the pool that its busy PG
       follows; a request in A3 kept its PG busy for three clocks
     - ``slb_cnt_checker``: ``a_commit_lane``, ``a_commit_resolved``,
       ``a_commit_pool``, ``a_adm_cells``
   * - ``cons_step``, ``a_cnt_step``
     - from any state, every counter of the file moves in one clock by the
       plain adds of the admission and release lanes that hit it, taken lane
       by lane in the order of the file
     - ``slb_cnt_step_checker`` (bound into ``slb_cnt``): ``a_cnt_step``
   * - ``cons``, ``a_pg_counters``, ``a_queue_counters``,
       ``a_pool_counters``, ``a_global_counters``
     - every counter of the file equals a reference counter that the harness
       moves by the commit buses with plain adds, and every PG follows the
       pool of its reference
     - ``slb_cnt_checker``: ``a_pg_min_update`` to ``a_total_update``
   * - ``cons_sum``, ``a_total_balance``
     - cells admitted less cells released on the commit buses equals the
       buffer total
     - ``slb_cnt_checker``: ``a_total_balance``
   * - ``cons_sum``, ``a_pg_sum``, ``a_ghdrm_sum``, ``a_pool_sum``,
       ``a_pg_level``
     - the buffer total is the sum of every PG's M, S, H and G, the global
       headroom use the sum of every G, each pool's use the sum of S over the
       PGs that follow it, and each level S + H + G
     - ``slb_cnt_checker``: ``a_pg_sum_balance``, ``a_ghdrm_sum``,
       ``a_pool_split``, ``a_pg_level``
   * - ``rel``, ``a_rel_commit``
     - a release lane's total and level are the sums of its parts, and
       shared cells leave the pool of their PG, which holds shared cells
     - ``slb_cnt_checker``: ``a_rel_parts``, ``a_no_wrap``, ``a_pool_split``
   * - ``rel``, ``a_level_rise``
     - a PG's level rises only in the clock after an admission commit to
       it, so no release drains more than the PG holds
     - ``slb_cnt_checker``: ``a_level_rise``
   * - ``rel``, ``a_queue_sum``
     - the queue depths sum to the buffer total in every clock before a
       release reports an underflow (compared two clocks late, because the
       response comes two clocks after the counters show the commit)
     - ``slb_cnt_checker``: ``a_queue_total``
   * - ``pfctx``, ``a_pg_state``
     - the XOFF state of every PG follows the state rules of PFC transmit
     - ``slb_pfctx_checker``: ``a_pg_state``
   * - ``pfctx``, ``a_xon_level``
     - an XON bit (valid, class enabled, time zero) at *c* + 1 comes with a
       level at *c* + 1 at or below the XonThreshold of *c*
       (``slb_xon_level_checker``)
     - ``slb_xon_level_checker``: ``a_xon_level_sva``, and
       ``slb_pfctx_checker``: ``a_xon_level``
   * - ``pfctx``, ``a_xoff_request``
     - a PG that goes from XON to XOFF at *c* + 1 on an enabled port, with
       ``ready`` high, is in the request at *c* + 2 with the PauseTime of
       *c* + 1, unless it is back in XON at *c* + 2
     - ``slb_pfctx_checker``: ``a_xoff_rise``, ``a_xoff_latency``
   * - ``egr``, ``a_borrow_sum``
     - each port's shared use equals the sum of its queues' borrows, until a
       credit error and from the next clock with the port disabled
     - ``slb_egr_checker``: ``a_borrow_sum``
   * - ``egr``, ``a_shr_credit``, ``a_queue_credit``
     - no shared use or borrow passes S of its port, and no reserved use
       passes R
     - ``slb_egr_checker``: ``a_shr_bound``, ``a_borrow_bound``,
       ``a_rsv_bound``

The XOFF latency is counted in two parts.
An admission presented at *t* raises its event at *t* + 3 (Admission
pipeline of the specification), which the ``adm`` unit fixes and the
harness does not cover.
The ``pfctx`` harness covers the clocks from the event at *t* + 3, through
the XOFF state at *t* + 4, to the request at *t* + 5, so the request reaches
the MAC port 5 clocks after the admission, within the budget of 6.
The same holds for a PG that goes to XOFF by the level compare after a
commit that lowers XoffThreshold.

Run results
~~~~~~~~~~~

The table gives the result of each task in one ``make formal JOBS=2`` run
from a clean build folder, which took 184 s, with the wall-clock time of
each task, on this machine's 8 processors shared with other work at a load
average of 20 to 27.
The times include the seconds in which Yosys reads and prepares each
harness, and grow by several times under such a load.

.. list-table:: Formal tasks (``make formal``)
   :header-rows: 1

   * - task
     - mode and depth
     - result
     - run time
   * - ``adm``
     - k-induction, depth 6
     - proved
     - 98 s
   * - ``cons_step``
     - ABC ``dprove``
     - proved
     - 56 s
   * - ``cons``
     - k-induction, depth 2, update cut
     - proved
     - 29 s
   * - ``cons_sum``
     - bounded, 3 clocks (0 to 2), update cut
     - passed to depth 3
     - 12 s
   * - ``rel``
     - bounded, 5 clocks (0 to 4)
     - passed to depth 5
     - 47 s
   * - ``pfctx``
     - k-induction, depth 4
     - proved
     - 7 s
   * - ``egr``
     - bounded, 5 clocks (0 to 4)
     - passed to depth 5
     - 23 s
   * - ``rel_cover``, ``c_drained``
     - cover, depth 7
     - reached in clock 6: PG 0 charged to all four buckets and the buffer
       total back at zero
     - 56 s
   * - ``pfctx_cover``, ``c_xoff_xon``
     - cover, depth 12
     - reached in clock 5: an XOFF frame for PG 0 taken, then an XON frame
     - 3 s
   * - ``egr_cover``, ``c_repaid``
     - cover, depth 6
     - reached in clock 5: queue 1 borrows shared credit and repays it to
       zero with no credit error
     - 23 s

Every counter of ``slb_cnt`` is proved equal, in every reachable state, to
a reference counter moved by plain adds, under the commit-bus assumptions
above.
The step lemma carries the part that the solvers could not do inside an
induction, and every run time below was taken at a load average of 20 to
35 on the 8 processors.
With ``smtbmc`` the lemma ran for 4 to 5 minutes in yices and 2 minutes in
bitwuzla, and ABC's ``pdr`` ran for 1 to 4 minutes, each without an answer,
while ``dprove`` proves it in about a minute, because the low bits of the
file's sum and of the plain adds share their structure once both are added
lane by lane.

The conservation sums (``a_total_balance``, ``a_pg_sum``, ``a_ghdrm_sum``,
``a_pool_sum``, ``a_pg_level``) are still bounded, and their depth does not
reach a drain.
With the update cut, so that only plain adds remain, k-induction of the sums
with the counters assumed equal to their references ran for 2 minutes in
yices and 4 minutes in bitwuzla, k-induction of ``a_pg_level``,
``a_ghdrm_sum`` or ``a_total_balance`` alone ran 2 to 3 minutes in yices,
and a bounded run of the sums stayed in clock 3 for 4 minutes, each without
an answer.
``dprove`` on ``cons_sum`` ended undecided after 113 s.
The sums add 16-bit counters of four PGs and four buckets against the total,
in another order than the counters take their lanes, which the bit-level
solvers do not prove.
Since the counters themselves are proved (``cons``), only the arithmetic of
the sums stays bounded, and ``slb_cnt_checker`` checks the sums in every
simulation.

The ``rel`` and ``egr`` tasks are unchanged in depth, and their depths do
not reach the cases of their covers, which need 7 clocks for ``rel`` and 6
for ``egr``.
No new attempt was made on ``rel`` beyond a short bounded run with the
counter update cut and left free, which had not finished clock 3 after
2 minutes, so the release pipeline limits it at least as much as the file.
For ``egr``, the harness was tried with strengthening invariants on the
registers of ``slb_egr`` (the registered shared-use terms
``egr_shr_kept_g2``, ``egr_wanted_row_g2`` and ``egr_wanted_carry_g2``
summing to the borrows until a credit error, ``egr_shr_size_g2`` holding S
of an enabled port, and every credit of a port disabled in the last clock at
zero) and with step lemmas that state each queue's credit update and each
port's shared-use update as plain adds, cut in the same way.
k-induction of the invariants ran 11 minutes in yices and ABC's ``pdr``
12 minutes, ``dprove`` on them was undecided, ``pdr`` and ``dprove`` on the
step lemmas ran 5 to 7 minutes, and a bounded run of the cut harness stayed
in clock 5, each without an answer, so none of these is in the harness.
The conservation and credit invariants are checked beyond these depths only
by their SVA forms in simulation.

The ``cons`` proof is unbounded, but it assumes the release commits of
``a_rel_commit``, which the ``rel`` task checks to 5 clocks.

The ``pfctx`` proof is unbounded, but it assumes that a level rises only
after an admission commit, which the ``rel`` task checks to 5 clocks, and
that a level is at least its headroom counts, which ``cons_sum`` checks to
3 clocks.

Negative controls
~~~~~~~~~~~~~~~~~

``make formal-controls`` (``formal/controls.sh``) applies each row of
``formal/controls.tsv`` to its own copy of ``rtl/`` and runs that row's task
on it as a bounded check to the row's depth, so that a failure is a trace
from reset and not a failed induction step.
A ``_step`` row runs through ``formal/dprove.sh`` as in ``make formal``,
with no depth, and counts as caught only when the task fails and asserts
nothing but the row's assertion, because ``dprove`` joins the assertions
into one output.
The rows are deliberate test bugs, at least one for each proof, and a row
is caught only when its task ends in FAIL on the row's assertion.

.. list-table:: Negative controls (deliberate test bugs, ``formal/controls.tsv``)
   :header-rows: 1

   * - row, task, depth
     - planted change
     - result
   * - ``busy``, ``adm``, 8
     - ``rtl/slb_adm.v``: the busy flag leaves out the PGs committing in A4
     - caught, ``a_adm_commit`` fails in clock 5
   * - ``pool``, ``cons``, 6
     - ``rtl/slb_cnt.v``: a PG moves to its new pool with a shared charge in
       flight
     - caught, ``a_pg_counters`` fails in clock 3
   * - ``carry``, ``cons_step``
     - ``rtl/slb_cnt.v``: a carry out of the low byte leaves the high byte
       unchanged
     - caught, ``dprove`` finds the lemma's output asserted
   * - ``clamp``, ``rel``, 7
     - ``rtl/slb_rel.v``: a release drains a span that is already empty
     - caught, ``a_rel_commit`` fails in clock 5
   * - ``xon``, ``pfctx``, 10
     - ``rtl/slb_pfctx.v``: an XON is offered in the clock that an admission
       raises the level
     - caught, ``a_xon_level`` fails in clock 5
   * - ``xoff``, ``pfctx``, 10
     - ``rtl/slb_pfctx.v``: the minimum gap holds back a new XOFF
     - caught, ``a_xoff_request`` fails in clock 5
   * - ``repay``, ``egr``, 6
     - ``rtl/slb_egr_queue.v``: a return larger than the borrow repays the
       shared use in full
     - caught, ``a_borrow_sum`` fails in clock 5

All seven were caught in one ``make formal-controls JOBS=2`` run, which
took 152 s on the shared machine at a load average of 26 to 28, right after
the ``make formal`` run above.
With the cut, ``pool`` is caught as a bounded run of the ``cons`` task in
10 s.

Reference model
---------------

The reference model is the class ``slb_model`` in
``dv/model/slb_model.sv``, written from the interface specification alone.
It holds every counter, threshold bank, register and PFC state as plain
integers and steps one clock at a time.
Each step first predicts the outputs of the clock from the state left by
earlier clocks, then takes the inputs presented in the clock and computes the
state of the next one.
The model never reads an output of the design.
A PFC frame is taken in a clock where the model's own ``pfc_req_valid`` and
the MAC's ``pfc_req_ready`` are both high.

Two copies of the counters are kept.
The view holds the effect of every request taken so far, and the lanes of a
clock are resolved on it in lane order, admissions and releases each on the
state at the start of the clock.
The committed copy is C(*c*), which trails the view by the deltas of the
three latest clocks and feeds the register reads, the watermarks, the PG levels of
PFC transmit and the service pool rule.
A short history of the last six clocks gives the responses at *t* + 4 and
*t* + 6, the events of *c* - 3 and the admissions that block a pool change.

.. list-table:: What the model implements
   :header-rows: 1

   * - area
     - rules
   * - reset and ready
     - reset while ``rst_n`` is low, ``ready`` from the third clock after the
       clock in which the release is sampled, no response for requests in
       flight, no request taken while ``ready`` is low
   * - admission
     - bad length, disabled port (PORT_ENABLE and the port mode), buffer
       total, then minimum, shared, PG headroom and global headroom, with
       the shared test exact for every alpha code and a negative free space
       when a pool was lowered below its use
   * - release
     - drain of G, H, S and M in that order, the queue depth clamped at zero,
       the underflow flag for short drains and bad lengths
   * - service pool
     - a PG follows the pool of its active set once S is zero in C(*c*) and
       no admission for it was presented in *c* - 3 to *c*
   * - watermarks
     - the peak of every watermark in C(*c*), and the WM_CLEAR restart
       w(*w* + 2) = V(*w* + 1) with the selections that restart nothing
   * - PFC transmit
     - XOFF and XON state, send-XOFF and XON-owed flags, gap and refresh
       counters, urgent and due requests, the class-enable vector and times,
       and the frame taken
   * - quantum tick
     - one 24-bit phase accumulator for every port, adding the quanta per
       clock of the port mode (QPC_50G in mode 3) from the first clock with
       ``ready`` high, the yield held at 3
   * - PFC receive
     - the frame's bytes, length, port and bad flag as the stream gives them,
       the six checks in order at the last beat with the receive mode and
       port enable of that clock, the frame acting one clock later, and one
       pause timer per queue with its run flag, signed count and load phase
       (``dv/model/slb_egress_model.sv``)
   * - egress credits and eligibility
     - reserved use, borrow and shared use with consumptions applied one
       clock after they are presented and returns two clocks after, the
       credit error of the next clock, the eligible and flush vectors of
       the next clock, and the log of consumptions the credit driver reads
   * - PFC watchdog
     - the tick counter, the watch and recovery counts, storms and their
       events of the next clock
   * - side events
     - each clock fills ``side_events`` (``slb_side_events``) with the frame
       that acts, the credit error and the storms of the clock, for the
       statistics and interrupts
   * - ECN marking
     - the depth in the release view, the ramp from Kmin to Kmax with Pmax
       and Slope, and the three LFSRs advanced by 16 steps a clock
   * - registers
     - one wait state, the read value of the first access clock, writes at
       the end of the completing clock, byte strobes, field widths, PSLVERR
       for unmapped addresses and read-only writes, shadow and active banks
       with COMMIT, INT_STATUS and INT_ENABLE with ``irq``
   * - statistics and interrupts
     - every statistic counted two clocks after its event, writes with byte
       strobes and STAT_CLEAR taking the events from the clock before the
       write, the wrap at 2^32, and the five interrupt causes

The specification leaves a few cases open.
The model settles them as the table shows, and a change of the
specification changes these lines of the model.

.. list-table:: Cases the specification leaves open
   :header-rows: 1

   * - case
     - model
   * - RX_MODE with fewer than 16 ports
     - the reset value and writes keep only the bits of the configured ports
   * - WM_CLEAR written with byte 0 but without byte 1
     - index 0
   * - a counter pushed past 16 bits (a queue fed by admissions while
       releases of other queues drain its PGs)
     - exact integers, registers read the low 16 bits
   * - ECN with Kmax below Kmin
     - marked when the depth is at or above Kmax, as the marking rule
       states
   * - the bytes of a statistic that a write does not select
     - kept from the value that a read in the completing clock returns,
       and the events of the clock before the write are added on top, so a
       carry can reach them

Scoreboard
~~~~~~~~~~

``slb_scoreboard`` (``dv/model/slb_scoreboard.sv``) samples every port of
``slb_if`` at each falling edge, steps the model and compares.
Its class parameters are the interface's ``NUM_PORTS`` and ``NUM_PRIOS``
(defaults 16 and 8), and the model takes any size, so a bench at a reduced
size declares ``slb_scoreboard #(2, 2)``.
Its clock index counts rising edges, like the drivers.
A reset asserted in any clock resets the model in that clock.
An unknown value on a compared output counts as a mismatch.

.. list-table:: Compared outputs
   :header-rows: 1

   * - output
     - compared
   * - ``ready``, ``irq``, ``rx_tready``, ``egr_eligible``, ``egr_flush``
     - every clock
   * - ``adm_rsp_valid``, ``rel_rsp_valid``
     - every clock, every lane
   * - ``adm_rsp_admit``, ``adm_rsp_bucket``, ``adm_rsp_reason``,
       ``rel_rsp_ce``, ``rel_rsp_uflow``
     - when a response is expected on the lane
   * - ``pfc_req_valid``, ``pfc_req_cev``, ``pfc_req_time``
     - every clock, every port and class
   * - ``pready``
     - in every access clock (``psel`` and ``penable`` high) and while
       ``ready`` is low
   * - ``pslverr``
     - when ``pready`` is expected
   * - ``prdata``
     - when ``pready`` is expected in a read

The counts are ``errors`` and ``checks``, and ``checks_of(kind)`` and
``errors_of(kind)`` give them per kind (``ready``, ``irq``, ``rx_tready``,
``egr``, ``adm_rsp``, ``rel_rsp``, ``pfc_req`` and ``apb``).
The first 20 mismatches are printed with the clock, the lane or port, the
expected and the seen value, and ``report()`` prints the totals.
The scoreboard gives no verdict itself, so a test must check ``errors``.

For every PG that the model sets to XOFF on an enabled port, the scoreboard
logs the clocks from the admission that raised the event (or from the clock
of the level compare) to the first clock in which the design's request is
valid with the PG's bit and a nonzero time.
The log is measured on the design's outputs, so it shows the design's
latency.
An entry is dropped when the port is disabled or the PG leaves XOFF before
the request appears.

.. list-table:: Accessors for the tests
   :header-rows: 1

   * - accessor
     - value
   * - ``pg_count(pg, kind)``
     - M, S, H or G of a PG in the committed state (kind 0 to 3)
   * - ``queue_depth(q)``, ``pool_used(k)``, ``ghdrm_used()``, ``total()``
     - the other committed counters
   * - ``pg_hdrm_peak(pg)``, ``pg_xoff(pg)``
     - the headroom watermark and the PFC state of a PG
   * - ``admits(pg, bucket)``, ``drops(pg, reason)``
     - responses predicted since the start of the run, -1 for any
   * - ``xoff_latency_max(source)``, ``xoff_latency_count(source)``
     - worst and count of the latency log, source 0 for admission events,
       1 for the level compare, -1 for both
   * - ``model.stats.get(kind, entry)``, ``model.stats.wraps_of(kind, entry)``
     - a statistic as a read in the next clock would return it, and the
       times it wrapped
   * - ``model.check_conservation()``, ``model.internal_errors``
     - conservation in the committed state, and releases that would take a
       pool or the total below zero

The model reads unknown inputs as zero and has no rule for APB transfers that break
the protocol.

The statistics are the class ``slb_stats_model``
(``dv/model/slb_stats_model.sv``), which holds the counters, their address
decode and the events of the last two clocks.
The model counts drops and marks from the responses it predicts, with the PG
or queue of the request, and frames from its own ``pfc_req_valid`` and the
MAC's ``pfc_req_ready``.
The received frames, credit errors and watchdog storms that the other
statistics and interrupt causes 2 to 4 count come from the record
``slb_side_events`` (``dv/model/slb_side_events.sv``), which the model reads
at the end of every clock.
Until PFC receive and the egress side are modeled the record stays empty, so
those statistics and causes are expected to stay zero.

Egress scheduler
----------------

The egress scheduler (``slb_sch_top``) has a testbench of its own,
``slb_sch_tb`` (``dv/sch/slb_sch_tb.sv``), with the file list
``dv/sch/slb_sch_tb.f`` and the regression ``dv/sch/tests.list``, whose rows
have the format of the engine's list.
A test whose name begins with ``sch_`` is a scheduler test, and
``make test TEST=sch_name SEED=n`` builds and runs it in both simulators
from a random initial state of the design, with assertions on.
The macros ``SLB_NUM_PORTS`` and ``SLB_NUM_PRIOS`` (16 and 8 when not
defined) set the size, as in the engine's testbench.
Every test runs at 16 x 8, and a test written for the reduced size also runs
at 2 x 2, so no test assumes a port or a class that the smaller size lacks.
A run ends with ``TEST PASSED name seed=n`` or a line that begins with
``TEST FAILED``.
It fails on a scoreboard error, on a failed bound checker, on a miss of a
test's own checks and on the cycle watchdog that each test sets.

Scheduler testbench
~~~~~~~~~~~~~~~~~~~

The scheduler is verified at ``slb_sch_top`` by a class-based,
constrained-random testbench.
Every input and output is compared with the reference model by the
scoreboard in every clock, and each test adds checks of its own that are
computed from the specification, not from the model.

.. list-table::
   :header-rows: 1

   * - class
     - file
     - job
   * - ``slb_sch_env``
     - ``env/slb_sch_env.sv``
     - clock count, drive loop after each posedge, sample loop at each negedge,
       irq history, the scoreboard
   * - ``slb_sch_qm_model``
     - ``env/slb_sch_qm_model.sv``
     - the queue manager: packets and their lengths per queue, the enqueue lanes,
       one report for every grant at a latency drawn from ``lat_min`` to
       ``lat_max``, injected reports for error tests
   * - ``slb_sch_elig_driver``
     - ``env/slb_sch_elig_driver.sv``
     - ``egr_eligible`` and ``egr_flush``: levels set by the test, random pauses
       (10 to 200 clocks), credit drops (1 to 3 clocks) and flushes (5 to 100
       clocks), and the bits presented in every clock
   * - ``slb_sch_apb_master``
     - ``env/slb_sch_apb_master.sv``
     - blocking APB4 reads and writes, random idle clocks, random ``pprot`` and
       idle bus values, a transfer cut by a reset set up again
   * - ``slb_sch_reset_driver``
     - ``env/slb_sch_reset_driver.sv``
     - ``rst_n`` asserted within a clock, before or after its negedge, held for a
       number of clocks and released after a posedge
   * - ``slb_sch_grant_monitor``
     - ``env/slb_sch_grant_monitor.sv``
     - grants per clock, queue and port, and bytes (packet length plus OVERHEAD)
       of the normal grants, over a window
   * - ``slb_sch_traffic``
     - ``env/slb_sch_traffic.sv``
     - random enqueues to a set of queues, up to three a clock, bounded per queue
   * - ``slb_sch_base_test``
     - ``tests/slb_sch_base_test.sv``
     - reset, the test body, the drain, the end checks and the result line

Stimulus is drawn from a seeded generator of the testbench's own (splitmix64)
rather than from ``randomize()``, so both simulators run the same stimulus for a
seed and a run costs no solver calls.
Settings are drawn under the register rules by ``slb_sch_queue_cfg``, which
also draws values that the minimum rules must correct (quanta below 256,
estimates of zero).

Drivers change the inputs right after the posedge that starts a clock, and the
monitors and the scoreboard sample at the negedge.
``rst_n`` is high at time zero and falls one time unit later, so the
asynchronous resets see an edge whatever the random initial state.
The design starts from a random initial state in both simulators.

Queue-manager model
^^^^^^^^^^^^^^^^^^^

Packets appended by a test wait for a lane and are presented in order, up to
three in a clock, on a random choice of lanes.
A lane is taken when ``ready`` is high in its clock, and is presented again
otherwise.
A grant dequeues the head packet of its queue, and a grant of a queue that the
model holds no packet for stops the run.
The report of a grant carries the packet's length and the grant's discard bit.
A share of the grants of one clock take the latency of the grant before them,
so several reports of one queue meet in one clock.
Reports that are due in a clock with no free lane wait, which lengthens their
latency.

A reset of the scheduler resets the model: the packets it holds are lost, and
the reports it still owes are kept as stale reports that a test can present
after the reset.
The scheduler's count saturates at 65,535, and the model drops a taken packet
beyond that many held in its queue.
This rule is exact only while the queue holds no candidate, which the error
test ensures, and a loss that the model cannot see (the overflow by a cancel)
is given to it by the test.

Base test and drain
^^^^^^^^^^^^^^^^^^^

``run()`` releases the initial reset, starts the environment, sets every queue
eligible, runs the body and then drains.
The drain ends random pauses and flushes, sets every queue eligible and waits
until every packet is granted.
Packets that shapers or pauses still hold after ``drain_normal_clocks`` are
flushed, and their number is printed.
It then waits for every report, reads Q_STATE of every queue, which must read
zero (the scoreboard compares the same reads with the model), and reads
INT_STATUS, which must hold no cause that the test has not allowed.

Every run also checks, in every clock and independently of the model, the
contract at the grant: a normal grant at *g* only when the queue's eligible bit
presented at *g* - 2 was high and its flush bit low, and a discard grant only
when its flush bit was high then.
At the end, the packets taken by the scheduler must equal the packets granted
plus those lost to overflow or to a reset, the queue manager must hold and owe
nothing, and the scoreboard must have made checks and counted no error.
A run stops with TEST FAILED twenty clocks after the first scoreboard error and
on the cycle watchdog (``watchdog_clocks``, set by each test).

Scheduler reference model
~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model is the class ``slb_sch_model``
(``dv/sch/model/slb_sch_model.sv``), written from the interface
specification without reading the RTL.
It is exact at the top-level ports in every clock, so the scoreboard
predicts every grant lane, every APB response and ``irq``, not only the
long-run shares and rates.
It holds the state that the specification names, under the same names:
per queue N, O, D and T, per port P, the candidate, F and W, the grant
pointer A, the sampled eligibility and flush bits, the report lanes waiting
to be applied, the grant registers, the registers, the statistics and the
interrupt causes.

``step`` takes the inputs sampled in one clock, returns the outputs of that
clock and moves the state to the next one.
Inside a step the rules run in this order: the outputs, the start of an APB
access (whose read data is taken from the state of its first access clock),
the issue walk from A, the pick and round of every free port that holds a
packet, the report lanes in lane order against O, the enqueue lanes, a
statistic write or clear, the next state of every queue and port with an
event, the interrupt causes, every other register write and last the input
stage.
A step touches only the queues and ports with an event, and a queue without
one is examined once more in the next clock, because a strict-priority or
idle deficit can only change after an event or a Q_CFG write.
An enabled bucket without a charge is brought forward only when it is read.
Adding k rates and capping once at the burst equals k capped refills,
because the rate is never negative, and a write of an enable, a rate or a
burst first brings the bucket to the next clock under the old settings.

``slb_sch_scoreboard`` (``dv/sch/model/slb_sch_scoreboard.sv``) samples
every input and output at each falling edge, steps the model and compares
the outputs below.
It follows ``rst_n`` and ``ready`` on the interface, so it checks every run
from reset on without help from the drivers, and a reset in mid-traffic
resets the model with the design.
An unknown value on a compared output is a mismatch, and the base test fails
a run with any mismatch.

.. list-table:: Scoreboard checks
   :header-rows: 1

   * - compared
     - when
   * - ``gnt_valid``, ``gnt_discard`` and ``gnt_queue`` of each lane, as one
       value
     - every clock, the zero fields of an empty lane included
   * - ``ready``, ``irq`` and ``pready``
     - every clock
   * - ``pslverr``
     - at every completing transfer
   * - ``prdata``
     - at every completing read

Tests read the model through ``sb.model``: the counts, deficits and buckets
of every queue and port, the candidates, the settings in use, the
statistics, the latched causes and totals of picks by kind, cancels, rounds,
enqueues and lost packets.
The scoreboard takes ``rst_n`` to change in the first half of a clock, after
the rising edge, as every driver of the testbench does, because a release
between the falling and the rising edge would make the model expect
``ready`` one clock late.

Before the RTL was available, the model and the scoreboard were run in a
harness outside the repository, in which a second instance of the model
drove the outputs and the packets of each queue, O and every grant's bits
were checked in every clock.
Deliberate test faults were then placed, one at a time, in a copy of the
model, and the named test was run at 2 x 2 in the second simulator against
the RTL.

.. list-table:: Deliberate faults in a copy of the model
   :header-rows: 1

   * - fault
     - test
     - result
   * - the grant pointer always moves past the last port served
     - ``sch_random``
     - caught, grant lanes differ at clock 396
   * - the pick after a round takes D > 0 instead of D + quantum > 0
     - ``sch_random``
     - caught, grant lanes differ at clock 73
   * - the statistics drop the grants of clocks after an APB write
     - ``sch_stats``
     - caught, a GRANT_NORMAL read differs at clock 1528
   * - a bucket of exactly zero conforms
     - ``sch_random``, ``sch_shaper_burst_one``, ``sch_shaper_rates``,
       ``sch_config_traffic``
     - not caught

The last fault survives because no test of the regression leaves a bucket
at exactly zero, with all 16 fraction bits zero, at a pick.
A directed run outside the repository caught it, with a queue shaper of rate
zero, a burst and an estimate of 1,024 bytes and reports of 1,004 bytes, so
that the correction is zero with the reset overhead of 20.
Directed runs outside the repository (a count pushed past 65,535 by a
cancel, the outstanding limit with reports held back, unexpected and
zero-byte reports with a queue index off the range at 3 x 3, statistic
writes and clears under grants, a transfer held through a reset and shaper
settings changed under traffic) showed no mismatch between the model and the
RTL at 2 x 2, 3 x 3 and 16 x 8.

Scheduler checkers
~~~~~~~~~~~~~~~~~~

``dv/sch/checkers/slb_sch_binds.sv`` binds one checker into ``slb_sch_top``
and one into every instance of ``slb_sch_alloc``, ``slb_sch_port``,
``slb_sch_queue`` and ``slb_sch_shaper``, so they run in every scheduler
test and in both simulators.
They read the top-level ports and the unit buses of the interface
specification, never a signal inside a unit.
The grant checker keeps its own registered copies of ``egr_eligible`` and
``egr_flush`` for the two clocks of the eligibility lag, and the queue
checker keeps its own totals of enqueues, losses, grants and accepted
reports per queue, counted from the buses since the unit's reset.
The pick, queue and shaper checkers also compute the next candidate, deficit
and bucket from the rules and compare them one clock later.
These copies are registers of the checker module, never ``$past`` of a
signal declared in a generate block, which Verilator 5.052 takes from the
first instance of the block.
The properties use only ``|->``, ``##1``, ``$past`` and ``disable iff``,
because Verilator accepts ``or``, ``within`` and ``[->N]`` in sequences
without checking them.
The messages print ``$sampled`` values, the values that the property
judged.
Rules that also hold in reset start at the second clock edge, because the
first edge samples the block before its asynchronous reset has acted.

.. list-table::
   :header-rows: 1

   * - checker, bound into
     - properties
     - rule
   * - ``slb_sch_grant_checker``, ``slb_sch_top``
     - ``a_lanes_from_zero``, ``a_idle_lane_zero``
     - grant lanes are filled from lane 0 upward, and a lane with
       ``gnt_valid`` low drives zero on ``gnt_queue`` and ``gnt_discard``
   * -
     - ``a_two_per_port``
     - at most two grants of one port in a clock
   * -
     - ``a_grant_allowed``
     - a normal grant at *g* only when ``egr_eligible`` of its queue was
       high and ``egr_flush`` low at *g* - 2, a discard grant only when
       ``egr_flush`` was high at *g* - 2, and never a queue at or above
       ``NUM_QUEUES``
   * -
     - ``a_ready_in_reset``, ``a_no_grant_unready``, ``a_no_pready_unready``
     - ``ready`` low while ``rst_n`` is sampled low, and no grant and no
       ``pready`` while ``ready`` is low
   * -
     - ``a_pready_second_access``, ``a_second_access_ends``
     - ``pready`` only in the second access clock of a transfer, after a
       first access clock with ``ready`` high, and always there
   * - ``slb_sch_issue_checker``, ``slb_sch_alloc``
     - ``a_three_lanes``, ``a_lanes_used``
     - at most three packets issued in a clock, and an issuable candidate
       keeps packets only when all three lanes are used
   * -
     - ``a_port_issue``
     - a port issues only packets of its valid candidate, at most as many
       as it holds, as discards exactly when the candidate's flush bit is
       set, and is cancelled exactly when its candidate is neither flushed
       nor eligible
   * -
     - ``a_free``
     - ``free`` is high exactly for a port without a candidate or with its
       candidate issued in full or cancelled
   * -
     - ``a_port_lanes``, ``a_lane_count``
     - the grant lanes of the next clock carry each port's issued packets,
       with the candidate's queue and discard bit, and nothing else
   * - ``slb_sch_pick_checker``, ``slb_sch_port``
     - ``a_pick_when_free``, ``a_pick_made``
     - a port picks only when it is free, and a free port with a flushable
       queue, a ready strict-priority queue or a ready DWRR queue with credit
       before or after a round picks
   * -
     - ``a_flush_first``, ``a_flush_pick``
     - no other kind of pick while a queue of the port is flushable, and a
       flush pick names a flushable queue
   * -
     - ``a_strict_before_dwrr``, ``a_strict_order``
     - no DWRR pick (``pick_kind`` 2 or 3) while a strict-priority queue of
       the port is ready, and a strict-priority pick names the highest
       ready strict-priority class, with readiness formed from the port's
       inputs
   * -
     - ``a_credit_pick``, ``a_round_pick``
     - a pick in credit names a ready DWRR queue in credit in a clock with no
       round, and a pick after a round names a ready DWRR queue whose
       deficit plus quantum is above zero in a round clock
   * -
     - ``a_round_clock``, ``a_round_taken``
     - a round only in a clock in which the port is free, no queue is
       flushable, no strict-priority queue is ready, no ready DWRR queue is
       in credit and the pick, if any, is of kind 3, and then every ready DWRR
       queue of the port and no other takes the quantum
   * -
     - ``a_pick_pkts``, ``a_cand_pkts``, ``a_cand_register``
     - candidates of one or two packets, two exactly when the queue holds
       two or more, and the candidate register of the next clock is the pick
       of a free port or the packets that a partial issue left
   * -
     - ``a_cand_bits``
     - ``cand_elig`` and ``cand_flush`` are the sampled bits of the
       candidate's queue, and low without a candidate
   * -
     - ``a_class_buses``
     - ``q_take``, ``q_return``, ``q_cand_pkts``, ``q_issue_normal`` and
       ``q_issue_discard`` follow the pick, the candidate and the issue
   * -
     - ``a_port_charge``
     - the port bucket is charged with the port's normal grants at the
       estimate of the candidate's queue and corrected by the corrections
       of the port's queues, lane by lane
   * - ``slb_sch_queue_checker``, ``slb_sch_queue``
     - ``a_conservation``
     - enqueues taken less those lost at 65,535 equal N + the queue's packets
       in its port's candidate + the grants issued, in every clock
   * -
     - ``a_outstanding``, ``a_outstanding_bound``
     - grants issued equal reports accepted (in lane order against O) plus
       O, and O never exceeds OUT_LIMIT + 3
   * -
     - ``a_take_available``, ``a_enq_full_event``, ``a_unexpected_event``
     - a candidate never takes more packets than N, and the overflow and
       unexpected-report events are raised exactly in the clocks that the
       rules give
   * -
     - ``a_flags``, ``a_corrections``, ``a_deficit_step``
     - the flags for the pick follow N, O and D, each lane's correction is
       bytes + overhead - estimate for an accepted normal report and zero
       otherwise, and D follows its rule, saturating, cleared for a
       strict-priority queue and for an idle queue in credit
   * - ``slb_sch_shaper_checker``, ``slb_sch_shaper``
     - ``a_bucket_step``, ``a_conform``
     - every bucket follows its rule, full while disabled, capped at the
       burst and held above -2\ :sup:`37`, and conforms exactly when
       disabled or above zero

A failed property stops Verilator.
The second simulator runs on to the end of the test, which can then still
print ``TEST PASSED``, and exits with status 1, which the test runner counts
as a failure, so the test fails in either simulator under ``make test``.

Each property was seen to fail on a deliberate test bug, one at a time, each
applied to its own copy of ``rtl/`` in a build folder and never to ``rtl/``
itself.
A copy renames one unit and wraps it in a module of the unit's name and port
list, which connects every port through except the one that the bug changes,
so a bug stays at the unit's boundary, where the checkers look.
The copies were made by a script in the build folder, which is not part of
the repository.
Each copy ran one test in the second simulator at 2 x 2 with seed 1, except
the strict-priority order at 16 x 8, and copies with an unchanged wrapper of
``slb_sch_port`` and of ``slb_sch_queue`` passed
``sch_random`` first.
The table names the property that the bug was aimed at.
Every one of them failed, and the scoreboard, other properties or both
usually failed as well.

.. list-table:: Deliberate test bugs for the checkers
   :header-rows: 1

   * - unit
     - change
     - test
     - property that failed
   * - ``slb_sch_alloc``
     - ``gnt_valid`` lanes reversed
     - ``sch_random``
     - ``a_lanes_from_zero``
   * - ``slb_sch_alloc``
     - a bit of lane 0's ``gnt_queue`` set in the clock after a lane 0 grant
     - ``sch_random``
     - ``a_idle_lane_zero``
   * - ``slb_sch_alloc``
     - ``gnt_discard`` of lane 2 inverted on a grant
     - ``sch_random``
     - ``a_grant_allowed``, ``a_port_lanes``
   * - ``slb_sch_alloc``
     - lanes 1 and 2 given lane 0's queue when all three are valid
     - ``sch_random``
     - ``a_two_per_port``
   * - ``slb_sch_alloc``
     - ``cancel`` held low
     - ``sch_random``
     - ``a_port_issue``
   * - ``slb_sch_alloc``
     - every valid candidate that is not cancelled shown as issued in full
     - ``sch_random``
     - ``a_three_lanes``
   * - ``slb_sch_alloc``
     - port 1 shown as issuing nothing
     - ``sch_random``
     - ``a_lanes_used``
   * - ``slb_sch_alloc``
     - ``free`` held low for a port whose candidate is cancelled
     - ``sch_random``
     - ``a_free``
   * - ``slb_sch_alloc``
     - ``gnt_valid`` of lane 2 held low
     - ``sch_random``
     - ``a_lane_count``
   * - ``slb_sch_top``
     - ``egr_eligible`` taken as all ones by the units
     - ``sch_random``
     - ``a_grant_allowed``
   * - ``slb_sch_top``
     - ``ready`` low in clocks with a grant on lane 1
     - ``sch_random``
     - ``a_no_grant_unready``
   * - ``slb_sch_top``
     - ``ready`` high while ``rst_n`` is low
     - ``sch_random``
     - ``a_ready_in_reset``
   * - ``slb_sch_top``
     - ``pready`` also high in the first access clock
     - ``sch_random``
     - ``a_pready_second_access``
   * - ``slb_sch_top``
     - ``pready`` held low on writes
     - ``sch_random``
     - ``a_second_access_ends``
   * - ``slb_sch_top``
     - ``pready`` high in an access while ``ready`` is low
     - ``sch_reset_traffic``
     - ``a_no_pready_unready``
   * - ``slb_sch_port``
     - ``q_dwrr`` taken as all ones
     - ``sch_random``
     - ``a_strict_before_dwrr``
   * - ``slb_sch_port``
     - the highest ready strict-priority class hidden from the pick
     - ``sch_random`` at 16 x 8
     - ``a_strict_order``
   * - ``slb_sch_port``
     - ``flush_s1`` taken as zero
     - ``sch_random``
     - ``a_flush_first``, ``a_pick_made``
   * - ``slb_sch_port``
     - a pending candidate taken as issued in full
     - ``sch_random``
     - ``a_pick_when_free``
   * - ``slb_sch_port``
     - ``q_round`` also set for the class of a pick in credit
     - ``sch_random``
     - ``a_round_clock``, ``a_credit_pick``
   * - ``slb_sch_port``
     - ``pick_kind`` 2 shown as 3
     - ``sch_random``
     - ``a_round_pick``
   * - ``slb_sch_port``
     - ``q_round`` cut to its lowest set bit
     - ``sch_random``
     - ``a_round_taken``
   * - ``slb_sch_port``
     - ``q_count_two`` taken as all ones
     - ``sch_random``
     - ``a_pick_pkts``
   * - ``slb_sch_port``
     - ``cand_pkts`` of 2 shown as 3
     - ``sch_random``
     - ``a_cand_pkts``
   * - ``slb_sch_port``
     - bit 0 of ``cand_tc`` inverted
     - ``sch_random``
     - ``a_cand_register``
   * - ``slb_sch_port``
     - ``cand_flush`` also high for an eligible two-packet candidate
     - ``sch_random``
     - ``a_cand_bits``
   * - ``slb_sch_port``
     - ``q_return`` held at zero
     - ``sch_random``
     - ``a_class_buses``
   * - ``slb_sch_port``
     - ``pick_kind`` 1 shown as 0
     - ``sch_random``
     - ``a_flush_pick``
   * - ``slb_sch_port``
     - bit 0 of ``port_charge_bytes`` inverted
     - ``sch_random``
     - ``a_port_charge``
   * - ``slb_sch_port``
     - ``q_count_nz`` taken as all ones
     - ``sch_random``
     - ``a_take_available``
   * - ``slb_sch_queue``
     - enqueue lane 2 ignored
     - ``sch_random``
     - ``a_conservation``
   * - ``slb_sch_queue``
     - report lane 0 ignored
     - ``sch_random``
     - ``a_outstanding``
   * - ``slb_sch_queue``
     - ``outstanding`` shown 68 higher while not zero
     - ``sch_random``
     - ``a_outstanding_bound``
   * - ``slb_sch_queue``
     - ``err_rpt_unexpected`` also high while O is 3
     - ``sch_random``
     - ``a_unexpected_event``
   * - ``slb_sch_queue``
     - ``err_enq_full`` also high while N is 3
     - ``sch_random``
     - ``a_enq_full_event``
   * - ``slb_sch_queue``
     - the quantum taken one byte larger
     - ``sch_random``
     - ``a_deficit_step``
   * - ``slb_sch_queue``
     - ``count_two`` low while N is 2
     - ``sch_random``
     - ``a_flags``
   * - ``slb_sch_queue``
     - one added to ``rpt_corr`` while lane 0's is not zero
     - ``sch_random``
     - ``a_corrections``
   * - ``slb_sch_shaper``
     - the rate taken one step larger
     - ``sch_random``
     - ``a_bucket_step``
   * - ``slb_sch_shaper``
     - ``conform`` held high
     - ``sch_random``
     - ``a_conform``

Scheduler cover points
~~~~~~~~~~~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
``dv/sch/env/slb_sch_plan_coverage.sv``, in five modules that the bind file
places beside the checkers in ``slb_sch_top`` and in every instance of the
four units.
They read the same ports and unit buses as the checkers, so only the
design's own behaviour can reach them, and none reads the model.
Each point is named by its label, which Verilator writes into its coverage
data (``--coverage-user``), once for every instance of a unit, and which the
report of the Verilator regression counts over every run.
The pass action of each point also adds one to a tally by name in the
package ``slb_sch_cover_pkg``, and the module bound into ``slb_sch_top``
prints the tally at the end of every run as lines ``COVER name hits`` and a
closing ``COVER n of m points hit``, because the second simulator writes no
coverage data.
The two counts agree for a run in either simulator.

.. list-table:: Scheduler cover points
   :header-rows: 1

   * - point
     - condition
     - hit by
   * - ``grants_on_three_lanes``
     - three grants in one clock
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_first_grant``,
       ``sch_full_rate`` and 8 more
   * - ``grants_two_of_one_port``
     - two grants of one port in one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``grants_normal_and_discard``
     - a normal and a discard grant in one clock
     - ``sch_eligibility``, ``sch_random``, ``sch_stats``,
       ``sch_two_port_flush``
   * - ``three_enqueues_one_queue``
     - three enqueues taken on one queue in one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``reset_after_grants``
     - ``rst_n`` asserted in the clock after a clock with grants
     - ``sch_reset_traffic``
   * - ``reset_in_apb_transfer``
     - ``rst_n`` asserted in the clock after one with ``psel`` and
       ``ready`` high
     - ``sch_apb_map``, ``sch_reset_traffic``
   * - ``first_ready_clock_enqueue``
     - an enqueue in the first clock with ``ready`` high
     - ``sch_config_traffic``, ``sch_one_port``, ``sch_reset_traffic``,
       ``sch_reset_values`` and 1 more
   * - ``first_ready_clock_report``
     - a report in the first clock with ``ready`` high
     - ``sch_errors``, ``sch_reset_traffic``
   * - ``first_ready_clock_apb``
     - an APB transfer in the first clock with ``ready`` high
     - ``sch_apb_map``, ``sch_config_traffic``,
       ``sch_dwrr_min_quantum``, ``sch_dwrr_shares`` and 11 more
   * - ``irq_asserted``
     - ``irq`` rises
     - ``sch_errors``, ``sch_reset_traffic``
   * - ``apb_error_response``
     - a transfer completes with ``pslverr``
     - ``sch_apb_map``
   * - ``split_candidate``
     - a two-packet candidate issues one packet on the last lane
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_full_rate``,
       ``sch_random`` and 7 more
   * - ``split_rest_issued_next_clock``
     - a split port issues its kept packet in the next clock
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_full_rate``,
       ``sch_random`` and 7 more
   * - ``two_splits_in_a_row``
     - a split in two clocks in a row
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_full_rate``,
       ``sch_random`` and 4 more
   * - ``cancel_at_issue``
     - a candidate cancelled at issue
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_errors``,
       ``sch_full_rate`` and 5 more
   * - ``issuable_left_waiting``
     - an issuable candidate gets no lane
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_full_rate``,
       ``sch_random`` and 5 more
   * - ``error_zero_byte_report``
     - a zero-byte report applied
     - ``sch_errors``
   * - ``three_reports_one_clock``
     - three reports applied in one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``three_reports_one_queue``
     - three reports applied on one queue in one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``pick_flush``
     - a flush pick (``pick_kind`` 0)
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_errors``,
       ``sch_random`` and 2 more
   * - ``pick_strict_priority``
     - a strict-priority pick (``pick_kind`` 1)
     - ``sch_config_traffic``, ``sch_dwrr_shares``, ``sch_first_grant``,
       ``sch_full_rate`` and 5 more
   * - ``pick_dwrr_in_credit``
     - a DWRR pick in credit (``pick_kind`` 2)
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 11 more
   * - ``pick_in_round_clock``
     - a pick after a round, in the round clock (``pick_kind`` 3)
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``pick_in_credit_after_round``
     - a pick in credit in the clock after a round
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 11 more
   * - ``pick_two_packets``
     - a pick of two packets
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``round_without_pick``
     - a round after which no queue has credit, so nothing is picked
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_first_grant`` and 9 more
   * - ``round_of_two_queues``
     - a round in which two or more queues take their quantum
     - ``sch_config_traffic``, ``sch_dwrr_shares``, ``sch_eligibility``,
       ``sch_full_rate`` and 9 more
   * - ``strict_over_dwrr_in_credit``
     - a strict-priority pick while a ready DWRR queue is in credit
     - ``sch_config_traffic``, ``sch_dwrr_shares``, ``sch_full_rate``,
       ``sch_one_port`` and 4 more
   * - ``flush_over_ready_queue``
     - a flush pick while a queue of the port is ready
     - ``sch_eligibility``, ``sch_random``, ``sch_stats``
   * - ``flush_rose_on_candidate``
     - a candidate picked as strict priority or DWRR issued as discards
     - ``sch_eligibility``, ``sch_random``, ``sch_stats``
   * - ``flush_fell_on_candidate``
     - a candidate picked for a flush issued as normal grants
     - ``sch_eligibility``, ``sch_random``, ``sch_stats``,
       ``sch_two_port_flush``
   * - ``flush_candidate_cancelled``
     - a candidate picked for a flush cancelled
     - ``sch_eligibility``, ``sch_random``, ``sch_stats``
   * - ``pick_in_issue_clock``
     - a pick in the clock in which the port's candidate is issued in
       full
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 12 more
   * - ``pick_in_cancel_clock``
     - a pick in the clock in which the port's candidate is cancelled
     - ``sch_config_traffic``, ``sch_eligibility``, ``sch_random``,
       ``sch_reset_traffic`` and 2 more
   * - ``port_shaper_holds_port``
     - a queue held back only by its port's shaper
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``, ``sch_random``,
       ``sch_shaper_burst_one`` and 2 more
   * - ``queue_shaper_holds_queue``
     - a queue held back by its own shaper
     - ``sch_config_traffic``, ``sch_random``, ``sch_reset_traffic``,
       ``sch_shaper_burst_one`` and 2 more
   * - ``outstanding_at_limit``
     - O at OUT_LIMIT
     - missed
   * - ``outstanding_above_limit``
     - O above OUT_LIMIT
     - missed
   * - ``count_at_maximum``
     - N at 65,535
     - ``sch_errors``
   * - ``error_enqueue_overflow``
     - an enqueue-overflow event
     - ``sch_errors``
   * - ``error_unexpected_report``
     - an unexpected-report event
     - ``sch_errors``, ``sch_reset_traffic``
   * - ``report_refused_after_accepted``
     - an unexpected report on a queue with grants outstanding, after an
       accepted lane
     - ``sch_errors``
   * - ``grant_and_report_one_queue``
     - a grant issued and a report corrected on one queue in one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 11 more
   * - ``round_grant_report_one_deficit``
     - a round, a normal grant and a report correction on one deficit in
       one clock
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_dwrr_shares``, ``sch_eligibility`` and 9 more
   * - ``round_saturates_deficit``
     - a round in a clock whose deficit terms pass the 24-bit range
     - missed
   * - ``idle_credit_cleared``
     - an idle DWRR queue with a positive deficit
     - ``sch_config_traffic``, ``sch_dwrr_shares``, ``sch_eligibility``,
       ``sch_errors`` and 11 more
   * - ``idle_debt_kept``
     - an idle DWRR queue with a negative deficit
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``,
       ``sch_eligibility``, ``sch_first_grant`` and 9 more
   * - ``report_below_estimate``
     - a report correction below zero (bytes plus overhead under the
       estimate)
     - ``sch_config_traffic``, ``sch_dwrr_shares``, ``sch_eligibility``,
       ``sch_errors`` and 11 more
   * - ``bucket_capped_at_burst``
     - an enabled bucket below its burst whose refill passes the burst
     - ``sch_apb_map``, ``sch_config_traffic``, ``sch_random``,
       ``sch_reset_traffic`` and 2 more
   * - ``bucket_below_zero``
     - an enabled bucket below zero
     - ``sch_config_traffic``, ``sch_dwrr_min_quantum``, ``sch_random``,
       ``sch_reset_traffic`` and 3 more
   * - ``bucket_cut_by_burst``
     - an enabled bucket above a burst written lower
     - ``sch_apb_map``, ``sch_config_traffic``, ``sch_random``
   * - ``charge_and_correction_one_bucket``
     - a grant charge and a report correction on one enabled bucket in
       one clock
     - ``sch_config_traffic``, ``sch_random``, ``sch_reset_traffic``,
       ``sch_shaper_burst_one`` and 2 more

Three points were missed by every run of the regression.
``outstanding_at_limit`` and ``outstanding_above_limit`` need report
latencies above the 29 clocks that the specification assumes, because a
queue granted two packets every clock holds at most 2 (L + 2) grants, 62 at
L = 29, and no test draws a longer latency.
``round_saturates_deficit`` cannot be reached at the top of the range,
because a round adds the quantum only to queues whose deficit is at or below
zero.
It needs a deficit near -2\ :sup:`23`, which a queue reaches, for example,
when many candidates picked for a flush are issued as normal grants after
the flush bit falls, each charging the estimate, and no test drives that.

Scheduler formal proofs
~~~~~~~~~~~~~~~~~~~~~~~

The scheduler's properties are proved in SymbiYosys on the whole block,
``slb_sch_top`` at 2 ports by 2 traffic classes (``NUM_PORTS=2``,
``NUM_PRIOS=2``), held by ``formal/slb_sch_harness.sv``.
``formal/run.sh -f formal/slb_sch_props.sby`` runs the tasks of
``formal/slb_sch_props.sby`` and fails unless every task ends in PASS, so a
failed, undecided or timed-out proof fails it.
Each task stops after 1,500 seconds of wall-clock time.
The file list is ``formal/slb_sch_files.f``.

The properties are stated in ``dv/sch/checkers/slb_sch_formal_props.sv``
over the top ports and the unit buses of Scheduler unit buses in the
interface chapter, and never over the registers inside a unit.
The harness instantiates that checker and connects the unit buses by
hierarchical name.
Each property is an assertion of one expression, as Yosys reads it through
``read_slang``, and the same file holds its concurrent form for simulation
(outside ``FORMAL``), which ``dv/sch/checkers/slb_sch_formal_binds.sv`` binds
into ``slb_sch_top``, so every scheduler test runs the concurrent forms in
both simulators.

Every task of the scheduler is proved unbounded by k-induction.
The cover task shows that the assumptions leave the cases of each property
reachable from reset.

Properties
^^^^^^^^^^

.. list-table:: Scheduler properties
   :header-rows: 1

   * - task, assertion
     - property
     - concurrent form in the testbench
   * - ``sch_packets``, ``a_packets``
     - for every queue, the packets taken on the enqueue lanes while
       ``ready`` is high, less the packets lost at 65,535, equal
       N\ :sub:`q` plus the queue's packets in its port's candidate plus the
       grants of the queue on the grant lanes
     - ``a_packets_sva``
   * - ``sch_packets``, ``a_grants``
     - for every queue, the grants on the lanes equal the accepted reports
       plus O\ :sub:`q`, with the acceptance of Reports (lane order against
       O\ :sub:`q`) applied to the report lanes taken at the top
     - ``a_grants_sva``
   * - ``sch_issue``, ``a_issue_bits``
     - a normal grant on the lanes at *g* only when ``egr_eligible`` of its
       queue was high and ``egr_flush`` low at *g* - 2, and a discard grant
       only when ``egr_flush`` was high at *g* - 2
     - ``a_issue_bits_sva``
   * - ``sch_issue``, ``a_lanes``
     - at most three packets issued in a clock, and at most two grants of one
       port on the lanes
     - ``a_issued_sva``, ``a_port_lanes_sva``
   * - ``sch_order``, ``a_strict_order``
     - a pick (``pick_valid``) of a queue that is not flushed is no DWRR pick
       while a strict-priority queue of the port is ready, and no
       strict-priority pick while a strict-priority queue of a higher class
       of the port is ready
     - ``a_strict_order_sva``
   * - ``sch_progress``, ``a_progress``
     - a queue that waits in clocks *c* to *c* + 2 has a grant on the lanes
       in one of the clocks *c* + 1 to *c* + 3 (below)
     - ``a_progress_sva``

The packets lost at 65,535 are those of the Enqueues rule: the count, the
enqueues, the returned and the taken packets are summed exactly, and what
passes 65,535 is lost, returned packets included.
The ready bit of a queue, its in-credit bit and its flushable bit are those
of Queue state, formed in the checker from N\ :sub:`q` and O\ :sub:`q`
(``count`` and ``outstanding`` of ``slb_sch_queue``), D\ :sub:`q`
(``deficit``), the shapers' ``conform`` outputs, Q_CFG bit 0 (``cfg_dwrr``)
and the checker's own copy of ``egr_eligible`` and ``egr_flush`` one clock
late.
A pick of a flushed queue is a flush pick and is not checked for order.

Progress bound
^^^^^^^^^^^^^^

A queue *waits* at *c* when it is ready at *c*, in credit if it is a DWRR
queue, and no other queue of its port can be picked before it by the rules
of Picking a candidate: no queue of the port is flushable, no
strict-priority queue of a higher class is ready and, for a DWRR queue, no
strict-priority queue is ready and no other DWRR queue is ready and in
credit.
Competitors are excluded because those rules let them hold the queue back
without a bound.
Flushes and strict priority come first whatever the wait, and the DWRR
pointer stays on a queue that is ready and in credit, whose deficit the
report corrections can keep above zero for as long as its packets are
shorter than the estimate.

While the queue waits, the pick rules name it in every clock in which its
port is free.
With ``NUM_PORTS`` ports, the grant walk reaches every issuable candidate
within ``NUM_PORTS`` - 2 clocks, because a port that finds no lane left has
at least two issuable ports ahead of it, and the pointer then moves at least
one port closer.
A candidate already pending at *c* therefore gets its first lane by
*c* + ``NUM_PORTS`` - 2 and, if it is split there, the rest in the next clock
as the first port of the walk, so the port is free by
*c* + ``NUM_PORTS`` - 1.
The queue is then picked, its candidate is pending in the next clock and
gets its first lane within ``NUM_PORTS`` - 2 more clocks, and the grant is on
the lanes one clock later.
A waiting queue is therefore granted by *c* + 2 ``NUM_PORTS`` - 1, provided
it waits until the clock before.
At 2 ports every issuable candidate gets a lane in every clock, and the
bound is 3 clocks: a split at *c*, the rest and the pick at *c* + 1, the
queue's candidate issued at *c* + 2 and its grant on the lanes at *c* + 3.
The formal proof is of the 2-port bound.
The concurrent form uses 2 ``NUM_PORTS`` - 1 at every size, and that bound
above 2 ports rests on the argument above and on simulation only.

Assumptions
^^^^^^^^^^^

All assumptions are on the inputs of ``slb_sch_top``.

.. list-table:: Harness assumptions
   :header-rows: 1

   * - input
     - assumption
     - reason
   * - ``rst_n``
     - low in the first clock only
     - reset at start, as in the engine's harnesses
   * - APB4
     - ``penable`` only in the clock after a setup clock or a wait state,
       and ``psel``, ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` held
       from the setup clock until ``pready``
     - the APB4 protocol; addresses, data and strobes are free, so every
       register can be written at any time under traffic
   * - report lanes
     - a lane presented with ``ready`` high answers a grant of its queue
       that was on the lanes at least one clock before and is not yet
       answered, with that grant's discard bit, and carries 1 to 16,383
       bytes
     - Reports
   * - enqueue lanes, ``egr_eligible``, ``egr_flush``
     - none
     -

The enqueue lanes are free and the counts keep their full 16 bits.
No trace from reset reaches 65,535, which takes 21,845 clocks of enqueues,
but the induction step starts from every state that satisfies the
invariants, so the saturation and the packets lost at it are in the proof.
Lanes presented while ``ready`` is low are free.

The ``sch_packets`` and ``sch_progress`` tasks also assert helper
invariants for the induction, each checked like a property from reset:

* the grant lanes carry the packets of each queue issued in the clock
  before (``port_q_issue_normal``, ``port_q_issue_discard``) with their
  discard bits;
* the report lanes of the input stage (``rpt_valid_s1``, ``rpt_queue_s1``)
  are those taken at the top in the clock before;
* a valid candidate holds one or two packets, ``q_cand_pkts`` shows them on
  its queue and nowhere else, and the candidate's ``cand_elig`` and
  ``cand_flush`` bits are the sampled bits of its queue;
* O\ :sub:`q` equals the grants that still wait for a report in the
  harness's model of the contract, plus the reports being applied and the
  grants on the lanes in that clock;
* O\ :sub:`q` plus the queue's packets in the candidate is at most
  OUT_LIMIT + 3;
* the two flops of the reset synchronizer (``slb_sync_cell`` in
  ``slb_rst_sync``), once released, stay released while ``rst_n`` is high,
  and ``ready`` is high only while it is released.

The last one reads the two flops inside the synchronizer cell, the only
helper that is not on a top port or a unit bus.
Without it the induction meets states in which the synchronized reset falls
with ``rst_n`` high.

Covers
^^^^^^

``sch_cover`` runs from reset to 14 clocks and passes only when every
cover point is reached.

.. list-table:: Cover points (``sch_cover``)
   :header-rows: 1

   * - cover
     - case
     - reached in clock
   * - ``c_cancel``
     - a candidate cancelled
     - 7
   * - ``c_strict``
     - a strict-priority pick while a DWRR queue of the port is ready and in
       credit, after an APB write of Q_CFG
     - 7
   * - ``c_issued``
     - a normal grant on lane 0
     - 8
   * - ``c_discard``
     - a discard grant on lane 0
     - 8
   * - ``c_split``
     - a two-packet candidate issued one packet over the last lane
     - 8
   * - ``c_report``
     - a report applied to a queue with outstanding grants
     - 10
   * - ``c_progress_bound``
     - queue 0 waits 3 clocks and is granted in the last clock of the bound
     - 11

Run results
^^^^^^^^^^^

The table gives one run of ``formal/run.sh -f formal/slb_sch_props.sby``
with ``FORMAL_JOBS=2``, from a clean build folder, which took 39 s on this
machine's 8 processors shared with other work at a load average of 7 to 9.
The times include the seconds in which Yosys reads and prepares the
harness.

.. list-table:: Scheduler formal tasks
   :header-rows: 1

   * - task
     - mode and engine
     - result
     - run time
   * - ``sch_packets``
     - k-induction, depth 2, bitwuzla
     - proved
     - 17 s
   * - ``sch_issue``
     - k-induction, depth 4, bitwuzla
     - proved
     - 4 s
   * - ``sch_order``
     - k-induction, depth 4, bitwuzla
     - proved
     - 4 s
   * - ``sch_progress``
     - k-induction, depth 5, bitwuzla
     - proved
     - 31 s
   * - ``sch_cover``
     - cover, depth 14, yices
     - every cover reached
     - 15 s

With yices and an earlier, smaller set of helper invariants, the induction
step of ``sch_packets`` and ``sch_progress`` ran 3 minutes without an
answer, and ABC's ``pdr`` ran 4 and 6 minutes without an answer.
Bitwuzla proved both once the helpers were complete, and the complete set
was not tried again in yices or ``pdr``.
The cover task takes about ten times longer in bitwuzla than in yices.

Negative controls
^^^^^^^^^^^^^^^^^

``formal/controls.sh -f formal/slb_sch_props.sby -t
formal/slb_sch_controls.tsv`` applies each row of the scheduler's table to
its own copy of ``rtl/`` and runs the row's task from reset as a bounded
check to the row's depth.
The rows are deliberate test bugs, at least one for each property, and a row
is caught only when its task ends in FAIL on the row's assertion.

.. list-table:: Negative controls (deliberate test bugs,
   ``formal/slb_sch_controls.tsv``)
   :header-rows: 1

   * - row, task, depth
     - planted change
     - result
   * - ``return``, ``sch_packets``, 14
     - ``rtl/slb_sch_port.v``: a cancelled two-packet candidate returns one
       packet to the count
     - caught, ``a_packets`` fails in clock 8
   * - ``drop``, ``sch_packets``, 14
     - ``rtl/slb_sch_queue.v``: a report accepted on lane 2 leaves the
       outstanding count unchanged
     - caught, ``a_grants`` fails in clock 11 (with the helper
       ``a_open_ok``)
   * - ``stale``, ``sch_issue``, 14
     - ``rtl/slb_sch_port.v``: a new candidate is issued on the eligibility
       bits of the clock before
     - caught, ``a_issue_bits`` fails in clock 8
   * - ``split``, ``sch_issue``, 14
     - ``rtl/slb_sch_alloc.v``: a candidate split over the last lane issues
       both packets
     - caught, ``a_lanes`` fails in clock 8
   * - ``lowest``, ``sch_order``, 14
     - ``rtl/slb_sch_port.v``: the strict-priority pick takes the lowest
       ready class
     - caught, ``a_strict_order`` fails in clock 10
   * - ``credit``, ``sch_progress``, 16
     - ``rtl/slb_sch_port.v``: the DWRR pick in credit starts from the
       pointer among every ready DWRR class
     - caught, ``a_progress`` fails in clock 11

All six were caught in one run with ``FORMAL_JOBS=2``, which took
28 s.

Limits
^^^^^^

* The proofs are at 2 ports by 2 classes only. The bound of
  ``a_progress`` at more ports is argued above and checked only by
  simulation.
* ``a_progress`` holds for a queue without competitors in its own port, as
  defined above. Long-run DWRR shares and shaped rates are not proved, and
  are left to the budget tests.
* Reports are assumed to follow the contract, so unexpected reports and
  zero-byte reports are not in the proofs. The concurrent forms in the
  testbench apply the acceptance rule and hold with unexpected reports too.
* Deficits, buckets, statistics, interrupts and the register read path are
  in the design under proof but no property reads their values, except the
  deficit's sign and the shapers' conform bits in the ready and in-credit
  terms.

Scheduler test plan
~~~~~~~~~~~~~~~~~~~

Every test runs at 16 x 8 and at 2 x 2, and every grant of every test is
compared with the reference model by the scoreboard and checked by the bound
checkers, besides the checks that the tables give.

The budget tests measure the figures of the scheduler's budget at
``slb_sch_top`` and print each one beside its target on a line of the form
``MEASURED <figure>: <value> (target <target>) PASS|FAIL``.
A figure that misses its target fails the test.
Every grant of these runs is also compared with the reference model by the
scoreboard, so a figure reached with a wrong grant still fails the run.
Expected values are the targets of the budget and the rules of the Egress
scheduler chapter of the interface specification, never values read from
the design.

The tests share ``slb_sch_budget_base_test``.
It keeps the chosen queues filled through the queue-manager model, counts
normal grants, discard grants and bytes (reported bytes plus OVERHEAD) per
queue from the grant lanes over a window of clocks, and gives each test the
enqueue, grant and report lanes of every clock.
Lengths are drawn from the test's own generator, so both simulators run the
same stimulus and print the same figures.
Reports come at the queue-manager model's latency of 1 to 29 clocks unless a
test says otherwise.

.. list-table:: Budget tests
   :header-rows: 1

   * - test
     - figure
     - target
     - stimulus
   * - ``sch_full_rate``
     - grants per clock, and clocks with fewer than three grants, over 10,000
       clocks
     - 3, and 0
     - 3 to ``NUM_PORTS`` ports from a random one, one to three backlogged
       classes each, strict priority or DWRR, lengths 64 to 1,518 bytes
   * - ``sch_one_port``
     - grants per clock of one port over 3,000 clocks
     - at least 1.5
     - one to three backlogged classes of a random port, reset settings or
       strict priority, lengths 64 to 1,518 bytes
   * - ``sch_two_port_flush``
     - grants per clock of each port over 3,000 clocks
     - at least 1.5 each
     - ports 0 and ``NUM_PORTS`` / 2; one flushes a backlog of one or more
       classes as discards, the other sends 64-byte frames on one class
   * - ``sch_first_grant``
     - worst clocks from the enqueue to the grant over 1,000 trials
     - at most 4
     - one packet into an empty queue of an idle port at a random clock,
       port and class, with one other port kept busy
   * - ``sch_dwrr_shares``
     - error of each DWRR queue's share of bytes against its quantum's
       share, in percent of that share
     - within 2
     - two to four DWRR classes of one port with distinct quanta (600 to
       4,000 bytes) and estimates (200 to 1,200 bytes), backlogged with random
       lengths, at least 1,200 packets per queue; one or two strict-priority
       classes with a packet in about 1.5 percent of clocks
   * - ``sch_dwrr_min_quantum``
     - grants per clock of one DWRR queue at 64-byte frames
     - at least 1.24
     - quantum written as 256 and as 64 (held as 256) on an unshaped port,
       each over 2,000 clocks, then the port shaped to 400 Gb/s
       (``0x682AAB``) over at least 40,000 clocks
   * - ``sch_reset_values``
     - queues granted within 1,500 clocks
     - ``NUM_QUEUES``
     - every queue backlogged with random lengths, no register written
   * - ``sch_shaper_rates``
     - error of the rate of reported bytes plus overhead against the
       programmed rate, in percent, over 2,000 to 6,000 packets per shaper
     - within 1
     - queue shapers and port shapers at 1, 10, 50, 100 and 400 Gb/s, with
       random lengths and an estimate of half or twice the mean length
   * - ``sch_shaper_burst_one``
     - packets granted beyond a bucket at zero, for a queue shaper and a port
       shaper, with an exact and with a wrong estimate; bytes sent beyond
       burst plus rate times clocks, in packets, with the exact estimate
     - at most 4
     - a burst of one packet, rates of 12 to 41 bytes a clock, reports 24 to
       29 clocks after the grant, 3,000 clocks per phase
   * - ``sch_shaper_burst_floor``
     - error of the rate against the programmed rate at the smallest burst
       of the Shapers section and at a quarter of it, over 2,000 packets per
       shaper, and the bytes that the cap cuts from a bucket computed from
       the lanes by the Shapers rules and compared with the model's every
       clock
     - within 1 and no byte cut at the smallest burst, no grant at a burst of
       zero; the quarter burst is printed
     - a queue shaper on a strict-priority queue and a port shaper over two
       DWRR queues at quantum 65,535 side by side, at 10 Gb/s, 100 Gb/s,
       400 Gb/s and 255 bytes a clock, random lengths with an estimate above
       the shortest, and a lone DWRR queue at the reset quantum with exact
       1,000-byte estimates at two and three times the rate
   * - ``sch_grant_rate_estimates``
     - grants per clock of two ports over 6,000 clocks per pair of estimates
     - 3.0 at estimates of 1,024 and 1,024, and a grant in every clock for a
       port at 1,024; the other pairs are printed
     - one backlogged DWRR queue on each of two ports at the reset quantum,
       packets whose length plus OVERHEAD equals the estimate, at the pairs
       1,538 and 1,538, 1,024 and 1,538, 1,024 and 1,024, and three random
       pairs from 1,024 to 1,538

.. list-table:: Functional tests
   :header-rows: 1

   * - test
     - stimulus
     - checks of its own
   * - ``sch_random``
     - random settings of every queue and port (strict priority or DWRR,
       quanta, estimates, rates, bursts, shapers, overhead), six phases of
       2,500 clocks of random traffic with random lengths, report latencies at
       1, at 29 and drawn from 1 to 29, pauses, credit drops, flushes, register
       writes under traffic
     - a thousand grants or more, discard grants seen; prints picks by kind and
       cancels
   * - ``sch_reset_traffic``
     - twelve resets of 1 to 8 clocks, each asserted while grants are
       outstanding and a candidate is pending; an enqueue, a stale report and an
       APB write in the first clock with ``ready`` high, the write set up two,
       one or no clocks before it; every fourth reset cuts a write of OVERHEAD
     - the enqueued packet granted three clocks after the first ready clock;
       the write ending one clock after the first ready clock (two when set up
       in it); ``irq`` rising in the clock computed from the write and the
       stale report; INT_STATUS bit 1 set and the stale report's queue with
       no reported bytes; the cut write in effect after the reset
   * - ``sch_errors``
     - reports without a grant, zero-byte packets, three reports of one queue
       in one clock, clears of INT_STATUS in the clock of an event, a queue
       filled to 65,535 with three lanes passing it, an enqueue at the maximum,
       the overflow by the cancel of a two-packet candidate, the full queue
       drained by discards
     - every INT_STATUS value, ``irq`` after enabling, disabling and clearing
       causes, the event winning over the clear, a clear without byte 0 strobed,
       the count of 65,535 and the packets lost
   * - ``sch_apb_map``
     - every mapped register at its reset value, random data, ones, random
       strobes and zeros; the minimum rules through strobes; read-only
       registers, holes of the map, random addresses and addresses beyond the
       configured size; STAT_CLEAR and INT_STATUS; a reset
     - every read against a register map of the test's own, pslverr with a read
       value of zero for unmapped addresses and on writes to read-only
       registers, the values after the reset
   * - ``sch_stats``
     - traffic with flushes and pauses, random reads and writes of the
       statistics with random strobes and values near the wrap, STAT_CLEAR, a
       queue granted every clock while its statistics are written
     - every statistic read against counts of the test's own, kept from the
       grant and report lanes and the APB bus, with writes and clears under
       the events of their clock; writes and clears that met an event counted
   * - ``sch_config_traffic``
     - writes under traffic of quanta, estimates, rates, bursts, strict
       priority and DWRR, queue and port shaper enables and OVERHEAD, most on
       queues that hold packets or grants; view reads
     - deficit zero two clocks after a switch to strict priority, bucket full
       two clocks after a shaper is disabled, bucket at or below a burst
       written under it
   * - ``sch_eligibility``
     - directed cases on random queues: eligibility falling between the forming
       and the issue of a candidate, flush rising on a pending candidate, flush
       falling on a flush candidate with and without eligibility, flush and
       eligibility both high; then random traffic with pauses, credit drops,
       flushes and eligibility dropped on queues with pending candidates
     - for every directed case the grants and their discard bit on the lanes
       three clocks after the enqueue, and a cancel counted by the model where
       none is granted; cancels seen in the random phase
   * - ``sch_strict_priority``
     - one strict-priority and one DWRR class at least on every port, random
       others, shapers, three phases of traffic with pauses, queues switched
       between strict priority and DWRR between phases
     - after every clock, on the model's state before that clock: no DWRR
       candidate formed while a strict-priority queue of the port was ready, and
       every strict candidate of the highest ready class; every normal grant
       traced from the grant log to the candidate it came from, and no DWRR
       grant from a candidate formed beside a ready strict-priority queue

Corner tests
^^^^^^^^^^^^

Two directed tests drive corners of the Egress scheduler chapter that the
random and budget tests reach rarely or never.
Every grant, ``pready``, ``irq`` and APB read of these runs is compared with
the reference model by the scoreboard, and each test also asserts the
outcomes that the chapter states, computed from the pins and the rules alone.
Ports and classes are drawn from the configured size, so both tests run at
16 x 8 and at 2 x 2.

``sch_bucket_zero`` sets a queue shaper to rate 0 and burst 1,024 bytes, with
an estimate of 1,024 bytes and packets of 1,004 bytes, so that with the reset
OVERHEAD of 20 one grant takes the bucket from full to exactly zero.
Q_BUCKET must then read zero, and a second packet must wait 300 clocks
without a grant because a bucket of zero does not conform.
A rate of one fraction bit is then written, and the queue must be granted
exactly four clocks after the write ends, while the bucket still reads zero
whole bytes.
The same is done with a port shaper and two classes of the port, where a
queue of another port must be served meanwhile, the strict-priority class
must be granted four clocks after the rate write and the DWRR class one clock
later, because that pick sees the bucket before the first charge.

``sch_corners`` runs four cases in turn.
Statistic writes (all bytes, two bytes, the maximum of a grant, discard and
byte count) and STAT_CLEAR, with and without byte 0, are repeated until each
ends in a clock with an event on the written statistic, and every statistic
read is compared with a value followed from the grant and report lanes.
With reports held back by the test, a strict-priority queue and then a
flushed queue must stop at 64 to 67 outstanding grants, stay stopped when
released reports bring the count to exactly 64, and resume with a grant
four clocks after the report that brings it to 63 is presented.
A queue held ineligible is filled to 65,535 packets, and one-clock
eligibility pulses form two-packet candidates that are cancelled, with no
packet, one packet before the cancel and three packets in the clock of the
cancel, so that the returned packets reach exactly 65,535 with no event and
then pass it, with INT_STATUS, ``irq`` and Q_STATE checked after each.
Last, ``psel`` and ``penable`` are held high by the test through three
resets under traffic (a Q_STATE read begun before the reset, a statistic
read begun in reset and an OVERHEAD write), and each transfer must have its
first access clock at the first clock with ``ready`` high and ``pready`` in
the next, the reads must return zero and the write must read back.

Notes on the budget measurements
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fed queues of ``sch_full_rate`` and ``sch_one_port`` are held ineligible
until their first packets are presented.
At three grants a clock the three enqueue lanes carry only what the grants
take, so a backlog still waiting for a lane would never reach the scheduler.

In ``sch_full_rate`` each DWRR queue has an estimate of 1,538 bytes (the
longest packet with its overhead, so every report credits the deficit) and a
quantum of four estimates.
The pick after a two-packet candidate that was split over the last lane sees
three estimates charged against one round, so a quantum of two estimates can
leave the port without a candidate for a clock.
With two ports, as at 2 x 2, that showed as 2.966 grants per clock.
This follows from the rules of Picking a candidate, and the specification
promises three lanes only while three or more ports hold issuable
candidates.
At 2 x 2 the test runs with the two ports that exist, and the rule for two
ports with two-packet candidates gives the same three grants a clock.

``sch_first_grant`` keeps one other port busy with two-packet candidates,
which leave at least one lane free, so the target holds beside it.
The specification gives *c* + 3 for this case, and every trial so far took
three clocks.

In ``sch_dwrr_min_quantum`` on the shaped port, 400 Gb/s allows at most
``0x682AAB`` / 65,536 / 84 = 1.24008 packets of 84 bytes a clock, so the
figure lies within 0.0001 of the target by construction.
The estimate is set to 84 bytes there, so that no report corrects a charge,
and the window runs from the first grant after a clock without one to
another such grant at least 40,000 clocks later.
At such a grant the pick saw the bucket in (0, 2 x RATE], because a deficit
below minus one quantum holds the pick for one clock, so a correct port shows
at least 1.24008 - 2 x 1.24008 / 40,000 = 1.24002.
A window of 20,000 clocks was too short for that bound and gave 1.23998 at
seed 3, a fault of the measurement and not of the design.

``sch_shaper_rates`` sets OVERHEAD to 4 and draws lengths per rate so that
every shaper sends about 0.1 packets a clock (1 Gb/s about 0.03): 1 to 8
bytes at 1 Gb/s, 1 to 40 at 10 Gb/s, 16 to 200 at 50 Gb/s, 64 to 400 at
100 Gb/s and 64 to 1,500 at 400 Gb/s.
Each burst holds the longest packet and four estimates, because a report
of an estimate above the length credits the bucket later, and a burst below
those credits would cut them and lower the rate.
The packets that the full bucket lets through are skipped, and the window
runs from grant to grant over 2,000 packets at 1 Gb/s, 4,000 at 10 to
100 Gb/s and 6,000 at 400 Gb/s, which fit in the time that 1 Gb/s needs.
With ports enough (10 or more) all ten shapers run at once on their own
ports.
With fewer, each phase gives every port either one port shaper or as many
queue shapers as it has classes, so 2 x 2 takes four phases.

In ``sch_shaper_burst_one`` the bucket of the Shapers section is computed
by the test from the lanes: a grant on the lanes at *g* was issued at
*g* - 1, and a report presented at *g* - 2 was applied then.
A run of packets beyond the bucket at zero starts with the issue after which
the bucket is at or below zero and ends when the bucket is above zero again.
The bound of four packets is the specification's (Shapers).
With the exact estimate the test also takes the most bytes that any run of
clocks sent beyond burst plus rate times clocks, from the grant lanes alone.
With a wrong estimate that excess is printed and not checked, because the
specification bounds it only by the unanswered grants times the error of the
estimate.

Scheduler run results
~~~~~~~~~~~~~~~~~~~~~

The regression below was run with ``make test-sch`` and a test list of these
rows, in both simulators, with the RTL and the testbench of the time: every
test of the plan at seed 1 at 16 x 8 and at 2 x 2, ``sch_reset_values`` also
at seeds 3, 4, 9 and 10 at 2 x 2 and seed 3 at 16 x 8, and ``sch_random`` at
seed 2 at 16 x 8 and seed 3 at 2 x 2.
All 82 runs passed, with no scoreboard error and no failed property.
The RTL of ``slb_sch_queue`` and ``slb_sch_shaper`` changed while the
regression ran, so some runs of the second simulator, which compiles each
run, used later RTL than the Verilator build.
Both simulators gave the same budget figures and the same cover tallies in
every run of that regression.
The figures were those of the table below, from the budget tests' own runs,
except 1.24006 for ``sch_dwrr_min_quantum`` on the 400G-shaped port at both
sizes, and worst rate errors of -0.36 percent at 16 x 8 and -0.39 percent at
2 x 2 for ``sch_shaper_rates``, both within their targets and with the test
files as they stood at that later run.

Figures of seed 1, identical in both simulators (``make test TEST=<test>
SEED=1``, and with ``PORTS=2 PRIOS=2`` for 2 x 2).

.. list-table:: Budget figures
   :header-rows: 1

   * - test
     - figure
     - 16 x 8
     - 2 x 2
     - target
   * - ``sch_full_rate``
     - grants per clock
     - 3.000
     - 3.000
     - 3
   * - ``sch_one_port``
     - grants per clock
     - 2.000
     - 1.906
     - at least 1.5
   * - ``sch_two_port_flush``
     - grants per clock, flushing port and sending port
     - 1.500, 1.500
     - 1.500, 1.500
     - at least 1.5 each
   * - ``sch_first_grant``
     - worst clocks to grant
     - 3
     - 3
     - at most 4
   * - ``sch_dwrr_shares``
     - worst share error, percent
     - -0.33
     - -0.20
     - within 2
   * - ``sch_dwrr_min_quantum``
     - grants per clock at 256, at 64 written, on the 400G-shaped port
     - 2.000, 2.000, 1.24008
     - 2.000, 2.000, 1.24008
     - at least 1.24
   * - ``sch_reset_values``
     - queues served
     - 128 of 128
     - 4 of 4
     - every queue
   * - ``sch_shaper_rates``
     - worst rate error of the ten shapers, percent
     - -0.28 (queue, 1 Gb/s)
     - -0.63 (queue, 400 Gb/s)
     - within 1
   * - ``sch_shaper_burst_one``
     - packets beyond the bucket at zero; bytes beyond burst plus rate, in
       packets
     - 4; 3.48
     - 4; 3.37
     - at most 4

.. list-table:: Clocks and run times of seed 1 (Verilator with coverage, second simulator with its compile, on a shared machine)
   :header-rows: 1

   * - test
     - clocks 16 x 8
     - Verilator s
     - second s
     - clocks 2 x 2
     - Verilator s
     - second s
   * - ``sch_shaper_rates``
     - 66,346
     - 48
     - 202
     - 119,001
     - 7
     - 8
   * - ``sch_dwrr_min_quantum``
     - 25,174
     - 15
     - 120
     - 24,802
     - 2
     - 4
   * - ``sch_first_grant``
     - 11,483
     - 7
     - 84
     - 11,129
     - 1
     - 4
   * - ``sch_full_rate``
     - 10,722
     - 8
     - 76
     - 10,088
     - 1
     - 6
   * - ``sch_dwrr_shares``
     - 6,465
     - 5
     - 38
     - 2,321
     - 0
     - 3
   * - ``sch_shaper_burst_one``
     - 6,833
     - 5
     - 20
     - 6,478
     - 1
     - 5
   * - ``sch_two_port_flush``
     - 4,532
     - 4
     - 21
     - 3,499
     - 0
     - 3
   * - ``sch_one_port``
     - 3,470
     - 3
     - 18
     - 3,072
     - 0
     - 4
   * - ``sch_reset_values``
     - 2,265
     - 4
     - 40
     - 1,565
     - 0
     - 4

The corner tests came after the runs of this table.
Run alone on the loaded machine, ``sch_corners`` took 15 to 16 s in
Verilator and 71 to 109 s in the second simulator at 16 x 8, and
``sch_bucket_zero`` 1 s and 10 to 14 s, with seeds 1 to 3 passing at both
sizes.

The Verilator build of the testbench took 364 s at 16 x 8 with two jobs.
The runner rounds to whole seconds, so 0 means under one second.
Without coverage and on a quieter machine the same runs took far less
(``sch_shaper_rates`` at 16 x 8 took 10 to 17 s in Verilator and 19 to 32 s
in the second simulator).

Over these runs 49 of the 52 cover points were hit, in both simulators, and
the tally printed by a run agrees with Verilator's coverage data of the same
run for every point (compared for ``sch_random`` at seed 1 at 16 x 8).

Known limits
^^^^^^^^^^^^

* The rate windows of ``sch_shaper_rates`` are not aligned to the bucket,
  so a window can end with up to four estimates charged ahead of the
  reports. With an estimate of twice the mean at 400 Gb/s this gave errors of
  -0.63 to -0.73 percent over 2,000 packets with a burst of one packet, part
  of it credits cut at the burst. The burst of four estimates and the longer
  windows were chosen for that.
* ``sch_first_grant`` covers an idle port beside at most one busy port.
  With three busy ports ahead of it in the walk the lanes are taken, the
  specification makes no promise, and the case is not measured.
* ``sch_dwrr_shares`` has no strict-priority class at 2 x 2, because both
  classes are needed for two DWRR shares.
* The bucket that ``sch_shaper_burst_one`` counts against is the test's own
  reading of the Shapers section, not the reference model's.
* The tests print clocks. Wall time is taken by the test runner.
* The three cover points that every run missed are listed under Scheduler
  cover points.
* A run in the second simulator in which a bound checker fails can still
  print ``TEST PASSED``, and only its exit status of 1 makes the runner count
  the failure.
