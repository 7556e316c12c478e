Slothbear-PFC microarchitecture
===============================

The block is built from units that exchange registered buses.
Widths, encodings and field positions come from ``rtl/slb_defs.vh``, which
every module includes after its ``NUM_PORTS`` and ``NUM_PRIOS`` parameters.
All state is in flops.
``slb_top`` holds only the units, the reset synchronizer and the wiring.

.. list-table:: Units
   :header-rows: 1

   * - unit
     - job
   * - ``slb_rst_sync``
     - reset synchronizer wrapper and the ``ready`` flop
   * - ``slb_csr``
     - APB4 slave, global settings, interrupts, read muxes
   * - ``slb_csr_bank``
     - shadow and active threshold flops of one PG
   * - ``slb_csr_ecn``
     - shadow and active ECN parameter flops of every queue, and their read
       multiplexer
   * - ``slb_csr_stat``
     - statistic counters, their event registers and request delay lines,
       and their read multiplexer
   * - ``slb_csr_stat_cnt``
     - one 32-bit statistic with its write port
   * - ``slb_adm``
     - three admission lanes, stages A1 to A4
   * - ``slb_rel``
     - three release lanes, stages R1 to R4 and the response delay
   * - ``slb_sum``
     - sum of several words by a carry-save tree and a parallel prefix
       adder, for the release sums
   * - ``slb_prefix_add``
     - sum of two words and a carry in, with the carries formed by a
       parallel prefix
   * - ``slb_ecn``
     - per-lane draw LFSRs, ECN parameter reads and the CE mark of each
       release
   * - ``slb_csa``
     - three-to-two carry-save tree, used for the ECN products and the
       admission rooms and credits
   * - ``slb_lane_sum``
     - sum of one field over the three lanes, at a given width
   * - ``slb_adm_*``
     - the admission stages and their adder trees, listed in the slb_adm
       section
   * - ``slb_cnt``
     - counter file, PG service pools, watermarks
   * - ``slb_qtick``
     - fractional quantum tick, shared by every port
   * - ``slb_pfctx``
     - PG hysteresis and per-port PFC request channels
   * - ``slb_pfcrx``
     - MAC Control frame parser and the pause timer of every egress queue
   * - ``slb_egr``
     - TX FIFO credits, eligibility and flush vectors, PFC watchdog
   * - ``slb_egr_queue``
     - lane sums, credit registers and update of one egress queue
   * - ``slb_egr_wd``
     - watchdog tick, watch and recovery counts of every egress queue

Synthesis builds a plain add as a ripple chain, so the carry-propagate adds
of ``slb_sum``, ``slb_qtick``, ``slb_egr``, ``slb_egr_queue`` and
``slb_adm_cand`` are instances of ``slb_prefix_add``, whose border synthesis
optimizes across.
The two egress units share their sum widths in the include file
``rtl/slb_egr_sums.vh``.
The statistic counters keep a prefix AND tree of their own, because with
``slb_prefix_add`` in its place ``make synth UNIT=slb_csr`` left them over
100 ps slower.

Pipeline timing
---------------

A request presented at clock *t* moves through four register stages.
Admissions and releases keep the same timing, so each sees the other's
groups at the same points.

.. list-table::
   :header-rows: 1

   * - clock
     - admission
     - release
   * - t
     - A1: length and port checks, 128-to-1 reads of the active thresholds
       and of C(t)
     - R1: length check, reads of C(t)
   * - t + 1
     - A2: forward the groups presented at t - 3 and t - 2, rooms at full
       width, candidate rooms for each outcome of the group resolving now
     - R2: forward the same groups, drain bounds
   * - t + 2
     - A3: pick the candidates with the outcome bits of group t - 1, add
       the release credits of group t - 1, decide lanes 0, 1 and 2
     - R3: apply the admission charges of group t - 1, split the drain over
       the same-PG lanes
   * - t + 3
     - A4: commit bus to the counter file and PFC transmit, response
       register
     - R4: commit bus to the counter file, response delay line
   * - t + 4
     - response
     - C(t + 4) holds the group
   * - t + 6
     -
     - response

The counter file adds the commit buses of clock *c* at the edge that ends
*c*, so C(c) holds every group presented up to *c - 4*.

Internal buses
--------------

Lane fields are packed by lane, as at the top-level ports.

.. list-table::
   :header-rows: 1

   * - bus
     - at clock c it carries
   * - ``adm_cm_*`` (valid, pg, pool, queue, bucket, cells, xoff)
     - the admitted packets of the group presented at c - 3; drops have
       valid low; ``xoff`` is the PFC event of the lane
   * - ``adm_rv_*`` (valid, pg, pool, queue)
     - the group presented at c - 2, which A3 resolves in c; valid for a
       request with a good length on an enabled port; pool is the PG's
       service pool read in A1
   * - ``rel_cm_*`` (valid, pg, pool, queue, min, shared, hdrm, ghdrm,
       qcells, level, total)
     - the cells drained by the release group presented at c - 3, per part,
       with level = shared + hdrm + ghdrm and total = level + min; valid for
       a release with a good length
   * - ``rel_rv_*`` (valid, pg, pool)
     - the release group presented at c - 2, which R3 resolves in c
   * - ``rel_pre_queue``
     - the queue of each release lane presented at c, combinational from the
       ports
   * - ``rel_deq_*`` (valid, depth, ect, discard)
     - the release group presented at c - 4 with its queue depth d; valid for
       a release with a good length
   * - ``adm_pg_busy``
     - one bit per PG: an admission request for it was presented at
       c - 3 to c
   * - ``cnt_*``
     - C(c), flop outputs of the counter file; ``cnt_pg_level`` is
       S + H + G, kept as its own counter
   * - ``cfg_*``
     - the active settings, flop outputs of ``slb_csr``; ``cfg_port_en``
       is already masked by the port mode
   * - ``cfg_port_mode_next``, ``cfg_qpc_*_next``
     - the port mode and quanta per clock at c + 1, with the write that
       completes at c, combinational from the registered transfer
   * - ``tick_yield``, ``tick_phase``
     - quanta yielded by the block's accumulator in c, and its phase, both
       flop outputs of ``slb_qtick``
   * - ``pfcrx_paused``
     - one bit per egress queue: the queue is paused at c
   * - ``pfcrx_evt_*`` (valid, port, reason, pause)
     - the frame that acts at c, whose last beat was taken at c - 1;
       reason 0 for an accepted frame, and ``pause`` set for an accepted
       PAUSE frame
   * - ``egr_evt_crd_err``
     - a return underflow or credit overrun in the update of c - 1
   * - ``egr_evt_storm``
     - one bit per egress queue: a storm at c - 1
   * - ``egr_rsv_used``, ``egr_borrow``, ``egr_shr_used``, ``egr_recover``
     - the credits and recovery state at c, for status reads

``slb_egr`` takes the release and credit-return lanes from the top-level
ports, and ``slb_csr`` takes the admission and release ports and the PFC
request handshakes for its statistics, each gated by ``ready`` inside the
unit.

Both pipelines forward from the commit buses.
Group t - 2 is on the bus at t + 1 and group t - 3 was on it at t, so the
release pipeline keeps a one-clock copy of the admission commit bus, while
the admission pipeline takes group t - 3 in A1, in the clock it is on the
bus.
A3 and R3 match their lanes against the other pipeline's resolving group in
A2 or R2, from its ``rv`` bus, and pick or add the registered commits in the
next clock.

slb_csr
-------

``slb_csr`` is the APB4 slave and holds every register of the block.
The per-PG threshold banks are in ``slb_csr_bank``, which contains one shadow
and one active flop set per PG and nothing else.
The per-queue ECN parameters are in ``slb_csr_ecn``, which holds the same two
sets per queue, written through the same registered transfer and copied by
the same COMMIT strobe.
The ``cfg_*`` outputs are the active bank and global register flops
themselves.

An APB transfer takes three clocks at the slave.

.. list-table::
   :header-rows: 1

   * - clock
     - work
   * - setup
     - nothing, ``penable`` is low
   * - first access
     - decode ``paddr``, select the read word over every mapped register,
       and register the read data, ``pslverr``, the word address, the PG
       index and field of a bank access, and the write data and byte mask
   * - completing
     - ``pready`` high; writes, W1C clears and COMMIT take effect at the
       edge that ends the clock
   * - next
     - ``wm_clr_valid`` pulse of a WM_CLEAR write

The completing clock works from the registered transfer alone, so the write
enables of the roughly 35,000 bank flops start at flops rather than at the APB
inputs.
A transfer starts only while ``ready`` is high, and ``pready`` is gated with
``ready``.

``cfg_port_en`` is a flop loaded from the next values of PORT_MODE and
PORT_ENABLE, so it changes at the same edge as the registers.
The next values of PORT_MODE and of the three QPC registers are also
outputs, for ``slb_qtick``, which forms the sum of a clock in the clock
before; they start at the registered transfer, not at the APB inputs.
INT_STATUS takes the OR of the interrupt events seen in a clock at the edge
that ends it, after the W1C clear of that clock, so a cause raised in the
clearing clock stays latched.
``irq`` is the AND-OR of the INT_STATUS and INT_ENABLE flops, with no flop of
its own.
The causes of bits 2 to 4 come from ``egr_evt_crd_err``, the OR of
``egr_evt_storm`` and a ``pfcrx_evt_valid`` with a nonzero reason, whose bus
timing is already the event clock.

The receive, credit and watchdog settings are global register flops like the
others, with one CRD_SHR_SIZE flop set per port.
PAUSE_STATE, CRD_SHR_USED and CRD_USED read ``pfcrx_paused``,
``egr_recover`` and the ``egr_*`` credit buses in the first access clock.

The read multiplexers for the shadow bank, the active bank, the ECN banks,
the counter file and the statistics are at most 128 words deep at the full
size and are placed in the first access clock, behind the input delay of
``paddr``.

Statistics
~~~~~~~~~~

``slb_csr_stat`` holds 347 statistics at the full size, 11,104 counter flops
and about 850 flops of event registers, delay lines and write selects.
An event takes two edges to reach a read.

.. list-table::
   :header-rows: 1

   * - clock
     - work
   * - e
     - the event is on its bus: an admission or release response, a PFC
       handshake, ``pfcrx_evt_*`` or ``egr_evt_storm``
   * - e + 1
     - event registers hold the lane valid bits with their PG, queue, port
       and reason; every counter decodes its own increment (0 to 3 for the
       lanes, 0 to ``NUM_PRIOS`` for WD_STORM) and adds it
   * - e + 2
     - the counter includes the event

A drop or a mark is counted on the PG or queue of its request, so
``adm_req_*`` and ``rel_req_*`` pass through delay lines of 4 and 6 clocks,
whose valid bits are loaded only while ``ready`` is high.

A statistic write or a STAT_CLEAR is decoded in the first access clock into
a select for each counter (a clear loads zero into every byte).
The counter takes the selected bytes at the end of that clock, behind its
adder, and the completing clock adds its events to them.
At the end of the completing clock the counter therefore holds what it would
hold had the bytes replaced its own in front of the adder in that clock, so
the events of the clock before still add.
The count differs only during the completing clock, when no read can sample
it, because the APB slave takes one transfer at a time.
The write select stays off the carry chain this way.
The carry from the low bits into the upper bits goes through a prefix AND
tree of the count, because synthesis builds a plain add as a ripple chain.
The tree carries a ``keep`` attribute, because synthesis otherwise folds the
carry from the low bits into its head and leaves a chain of one gate per bit
behind the events.

``make synth UNIT=slb_csr`` meets 2.083 ns before repair, with an ideal clock
and wires by fan-out: the worst path is ``paddr`` through a write select to
its counter at +107 ps, and ``paddr`` to the read data at +257 ps.

slb_cnt
-------

``slb_cnt`` holds the committed state C(c) in flops, and every output is a
flop output.
Each PG has five 16-bit counters (minimum, shared, headroom, global headroom
and level) and the service pool it follows.
The level counter takes the same deltas as S, H and G, so PFC transmit
compares a register with its thresholds instead of a sum.

The commit buses of clock *c* are added at the edge that ends *c*.
Each lane index is decoded once, in two halves, and the lane's valid joins
the high half, so the lane's cells, split by bucket, fan out to the entries
without a gate of their own.
An entry sees up to three added and three subtracted 6-bit terms.
The terms of one clock move a counter by less than 256 cells, so the update
adds them to the low byte only, in a sum two bits wider that synthesis builds
as a carry-save tree with one short carry network.
The two upper bits of that sum select the high byte, its increment or its
decrement, which are formed from the register beside the sum.

.. list-table:: Terms of each counter
   :header-rows: 1

   * - counter
     - added per admission lane
     - subtracted per release lane
   * - PG minimum M
     - cells of a minimum charge
     - ``min``
   * - PG shared S
     - cells of a shared charge
     - ``shared``
   * - PG headroom H
     - cells of a headroom charge
     - ``hdrm``
   * - PG global headroom G
     - cells of a global headroom charge
     - ``ghdrm``
   * - PG level
     - cells of a shared, headroom or global headroom charge
     - ``level``
   * - queue depth
     - cells
     - ``qcells``
   * - pool use U of pool k
     - cells of a shared charge with ``pool`` k
     - ``shared`` with ``pool`` k
   * - global headroom use GU
     - cells of a global headroom charge
     - ``ghdrm``
   * - buffer total T
     - cells
     - ``total``

The pool and global counters have no decode, so their terms are gated with
the lane's valid.
No counter is clamped.
The pipelines never drain more than their view holds, so a counter that wraps
points to a fault upstream rather than being hidden.

Shared charges and drains use the pool on the commit bus, which the pipelines
read from the PG's pool register in their first stage.
The pool register loads its ``cfg_pool`` field at every clock in which the
PG's shared counter is zero and ``adm_pg_busy`` is low.

Each watermark compares with the registered counter, so the compare is off
the update path.
The PG headroom watermark compares with the sum of the H and G registers.
A clear strobe loads the current value into the selected watermarks instead
of the larger one.

slb_pfctx
---------

``slb_pfctx`` holds the state of every PG and one request register set per
port.
Every clock it decodes the admission commit bus, compares each PG's level
counter with both thresholds of the active bank and updates the PG state.
In the same clock it builds the request of the next clock from the PG state
registers and from the send-XOFF, XON-owed and counter values of the next
clock, which already account for the frame taken in this clock, and registers
it.
An admission event at *t* + 3 therefore sets the state register at *t* + 4 and
the request register at *t* + 5.

.. list-table::
   :header-rows: 1

   * - stage
     - clock of an event
     - work
   * - P1
     - *t* + 3
     - decode ``adm_cm_*`` into event and commit bits per PG, compare
       ``cnt_pg_level`` with ``cfg_xoff_thr`` and ``cfg_xon_thr``, test
       H + G for zero, form the next XOFF, send-XOFF and XON-owed bits
       (the same logic runs in every clock for the state of that clock)
   * - P2
     - *t* + 4
     - PG state registers; frame taken, offers, gap and refresh counters,
       urgent and due per port
   * - P3
     - *t* + 5
     - request registers

.. list-table::
   :header-rows: 1

   * - register
     - width
     - contents
   * - ``pfctx_xoff_p2``
     - one per PG
     - XOFF state, output as ``pg_xoff``
   * - ``pfctx_send_xoff_p2``
     - one per PG
     - send-XOFF
   * - ``pfctx_owed_p2``
     - one per PG
     - XON-owed, output as ``pg_owed``
   * - ``g_port[p].gap_p2``
     - 16 per port
     - gap counter in clocks
   * - ``g_port[p].refresh_p2``
     - 15 per port
     - refresh counter in quanta before the yield of the previous clock,
       loaded with PauseTime / 2
   * - ``g_port[p].yield_p2``
     - 2 per port
     - ``tick_yield`` of the previous clock, zero after a load
   * - ``pfctx_valid_p3``
     - one per port
     - ``pfc_req_valid``
   * - ``pfctx_cev_p3``
     - one per PG
     - ``pfc_req_cev``
   * - ``pfctx_cev_xoff_p3``
     - one per PG
     - the classes of the request that were offered as XOFF
   * - ``pfctx_pause_p3``
     - 16
     - PauseTime of the clock in which the request was built

The time of a class is ``pfctx_pause_p3`` gated by its bit in
``pfctx_cev_xoff_p3``, so the request outputs depend on registers alone.
A frame taken clears send-XOFF for the classes of ``pfctx_cev_xoff_p3`` and
XON-owed for the other classes of the vector, and it reloads the refresh
counter when ``pfctx_cev_xoff_p3`` has a bit of the port.
The times are never decoded for this.
A PG makes the request urgent only while it is offered as XOFF and its next
send-XOFF bit is set.
A PG that has just become XOFF is therefore urgent from the clock in which its
state register is set, and a PG that is leaving XOFF or has become lossy in
that clock is not sent.

The due test reads the gap and refresh counters as they will be at the end of
the clock, with zero tests formed beside the counters rather than from the new
values.
The refresh counter is ``refresh_p2`` less ``yield_p2``, stopping at zero.
``tick_yield`` fans out to every port and every pause timer, so it is only
registered into ``yield_p2`` and selects one of four compares,
``refresh_p2`` at or below ``yield_p2`` plus 0 to 3, which tell whether the
counter reaches zero in this clock.

Each PG has two 16-bit magnitude comparators, which compare the registered
level counter with the threshold registers.
They feed only the PG's own state and offer logic, and neither lies on the
path of ``tick_yield`` or ``pfc_req_ready``.

slb_qtick
---------

``slb_qtick`` holds one phase accumulator for all ports, because the port mode
sets one speed for all.
The sum φ(c) + Q(c) of a clock is formed in the clock before and registered,
so that the 128 pause timers and the refresh counters select by a flop, not
by an adder.
In clock c - 1 the unit knows φ(c), which is the registered fraction of the
sum of c - 1 while ``ready`` is high and the phase register itself while it
is low, and it knows Q(c) from ``cfg_port_mode_next`` and
``cfg_qpc_*_next``, which already hold a write that completes at c - 1.
A write to PORT_MODE or a QPC register therefore changes the yield from the
first clock after its completing clock, as the specification has it.
The unit adds the next quanta per clock of each of the three speeds to φ(c)
in parallel, each in a parallel-prefix adder one bit wider than the phase
whose top bit is the carry into the whole part, and the next port mode
selects the yield and the fraction.
The registers are ``qtick_phase_t1``, φ(c), output as ``tick_phase``;
``qtick_yield_t1``, the whole part of the sum held at 3, output as
``tick_yield``; and ``qtick_frac_t1``, the fraction of the sum, which is
φ(c + 1) once ``ready`` is high.
After reset the phase is zero and the port mode 16 x 50G, so the yield and
fraction registers reset to the whole part and the fraction of the reset
QPC_50G.
slb_pfcrx
---------

``slb_pfcrx`` parses the MAC Control stream at one beat per clock and holds
the pause timer of every egress queue.
It keeps no copy of a frame.
Every beat adds its ``rx_tkeep`` bits to a byte count and its bad-frame flag
to a sticky bit, and advances a beat index.
The beats that carry fields write only those fields: beat 0 the port and the
destination address check, beat 1 the EtherType and opcode checks, and beats
2 to 4 the bytes 16 to 33 that hold the PAUSE time, the class-enable vector
and the class times.
The byte count saturates at 64 and the beat index at 7, so a long frame
cannot wrap them.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - F1
     - every beat, *f* for the last
     - count bytes, capture fields; on the last beat run the checks in their
       order and decide which classes the frame loads
   * - F2
     - *a* = *f* + 1
     - frame event registers (``evt_*``), load decode per queue, load value
       T - y(*a*) of each class
   * - F3
     - *a* + 1
     - run flag and count of the loaded timers, start phase taken from the
       shared load phase register, expiry compare and ``paused``
   * - F4
     - *a* + 2 on
     - start phase in the timer's own register

The checks of the last beat use the registered header bits, the byte count
and bad flag including the last beat, and the enable and receive mode of the
registered port.
A frame that ends on its first beat fails the length check, so the mode
check never needs the port of the current beat, which only ``evt_port``
takes.
The field registers are not double-buffered.
An accepted frame has at least eight beats, so the next frame writes bytes
16 to 33 no earlier than *a* + 2, after the timers have loaded.

.. list-table::
   :header-rows: 1

   * - register
     - width
     - contents
   * - ``pfcrx_beat_f1``
     - 3
     - beat index in the frame, saturating at 7
   * - ``pfcrx_length_f1``
     - 7
     - ``rx_tkeep`` bits of the earlier beats, saturating at 64
   * - ``pfcrx_bad_f1``
     - 1
     - an earlier beat had the bad-frame flag
   * - ``pfcrx_port_f1``
     - PORT_W
     - port of the first beat
   * - ``pfcrx_da_ok_f1``, ``pfcrx_type_ok_f1``, ``pfcrx_op_pfc_f1``,
       ``pfcrx_op_pause_f1``
     - 1 each
     - header checks of beats 0 and 1
   * - ``pfcrx_pause_time_f2``
     - 16
     - bytes 16 and 17, the PAUSE time, with the class-enable vector in the
       low byte
   * - ``g_time[i].time_f2``
     - 16 per class
     - bytes 18 + 2i and 19 + 2i
   * - ``pfcrx_evt_valid_f2``, ``pfcrx_evt_port_f2``,
       ``pfcrx_evt_reason_f2``, ``pfcrx_evt_pause_f2``
     - 1, PORT_W, 3, 1
     - the ``evt_*`` outputs
   * - ``pfcrx_load_prio_f2``
     - one per class
     - classes that the acting frame loads on ``pfcrx_evt_port_f2``
   * - ``pfcrx_load_phase_f3``
     - 24
     - φ(*a*) of the last frame that loaded a timer
   * - ``pfcrx_fresh_f3``
     - one per queue
     - the timer was loaded in the previous clock
   * - ``pfcrx_run_f3``
     - one per queue
     - run flag
   * - ``pfcrx_count_f3``
     - 18 per queue
     - signed remaining count in quanta
   * - ``pfcrx_start_phase_f4``
     - 24 per queue
     - load phase p0, valid from the second clock after the load

At 16 ports and 8 priorities the unit holds 5,836 flops, as reported by
``make synth UNIT=slb_pfcrx``, of which 5,632 are the timers.

``paused`` is the run flag of the clock gated by the expiry test, and has no
flop of its own, because ``slb_egr`` registers it into eligibility.
The expiry test compares ``tick_phase`` with the start phase as a tree of
bit pairs, since a plain magnitude compare is built as a chain.
To keep ``tick_phase`` off every other path, the start phase is loaded from
``pfcrx_load_phase_f3`` one clock after the load, and in that clock the
compare reads the shared register through ``pfcrx_fresh_f3``.
The count does not depend on the expiry either.
A running timer subtracts the yield even in the clock in which it expires,
because its count is not read again before the next load.
The count is formed for each of the four yields ahead of ``tick_yield``,
which only selects one of them, and the load value of each class is formed
the same way.

slb_rel
-------

A release drains its PG in the order G, H, S, M, so the cells that it can
reach form four nested spans: G, G + H, G + H + S and the whole PG.
The egress queue is a fifth span.
For each span a lane works out *left*, the cells that the span holds in the
lane's view less the lengths of the earlier lanes of its clock on the same PG
or queue.
The lane drains min(n, max(left, 0)) of each span, and its part of each
counter is the difference between two neighbouring spans.
This equals draining the lanes one after the other, so the lanes of a clock
need no chain between them.
A release is short when left is below n for the whole PG or for the queue.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - R1
     - *t*
     - length check, reads of M, S, H, G, the service pool and the queue
       depth from C(*t*); match bits against admission group *t* - 3
       (``adm_cm_*``), release group *t* - 3 (R3 registers), admission group
       *t* - 2 (``adm_rv_*``), release group *t* - 2 (``rv_*``) and the
       earlier lanes
   * - R2
     - *t* + 1
     - sum of the reads of each span, saturated, with and without the lane's
       length; the change of each span by groups *t* - 3 and *t* - 2 and the
       earlier lanes (delta); match bits against admission group *t* - 1
       (``adm_rv_*``) and release group *t* - 1 (``rv_*``)
   * - R3
     - *t* + 2
     - add delta and the matched charges of admission group *t* - 1
       (``adm_cm_*``), take out the matched span drains of release group
       *t* - 1, clamp each span to the length, split the parts
   * - R4
     - *t* + 3
     - ``cm_*`` to the counter file
   * -
     - *t* + 6
     - ``rsp_valid`` and ``rsp_uflow`` after a three-clock delay line

R1 works from the port side, so it only forms match bits.
R2 takes the cells of group *t* - 3 from one-clock copies of ``adm_cm_*`` and
of the R3 span drains, and those of group *t* - 2 from ``adm_cm_*`` and the R3
span drains of its own clock.
Delta is kept apart from the saturating sum of the reads, because the cells of
group *t* - 2 arrive in the same clock.
The cells of each admission on ``adm_cm_*`` are gated by its valid and split
by span once, for R2 and R3 alike.

R3 feeds its own next clock through the span drains of release group
*t* - 1, which are registers of their own beside ``cm_*``.
The loop is a 12-bit sum of eight terms (left, delta, three admission charges
and three release drains) and a clamp against the length.
Each part is the outer span's drain less the inner one's.
Adders of their own take the differences of the low bits of the two lefts and
of the length and the inner left, beside the signs, so the clamp cases only
select among them.
``cm_level`` and ``cm_total`` are the drains of the spans G + H + S and PG.

The reads saturate at 1023 cells, and so does their sum in R2.
Groups *t* - 3 and *t* - 2 and the earlier lanes move a span by at most 504
cells down and 378 up, and R3 by 189 each way, so a saturated left still
drains the whole packet, the response is unchanged and the sum stays within
12 bits.
R2 also registers left less the lane's length, saturated at 960, so R3 finds
both clamp conditions from sign bits.
The R2 and R3 sums and the part differences are built by ``slb_sum``, a
carry-save tree that ends in a parallel prefix adder.

``cm_pool`` is the service pool read in R1.
By the pool rule under Admission in the interface specification, it cannot
change before the commit while the release drains shared cells.
A release with a bad length has ``cm_valid`` low and drains nothing.

slb_adm
-------

``slb_adm`` decides three admissions every clock in four register stages.
The counters and limits are added up at full width in A1 and A2, and A2 also
forms one candidate room for every outcome of the admissions that it cannot
see yet.
A3 applies the release credits and decides the lanes by selecting among the
candidates, so its feedback loop holds selects, narrow compares and gates,
and no adder on a counter.
Only selects stand behind the lane index in A1, because the index arrives
late in the clock.
A2 keeps the admission and release group that is on the commit buses in its
clock (group *t* - 2) out of the rooms and adds it to the candidates as an
offset, so the range bits of a room wait for registers alone.
The release credits of A3 stay in carry-save form, and the carry chains of
the candidates and the compares are parallel prefixes.
The pool, global headroom and buffer space left in C(*t* + 1) are each one
``slb_sum`` in A1, because they add up to 17 words from the counter file and
both commit buses.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - A1
     - *t*
     - length and port checks; reads of the thresholds and of C(*t*) by the
       PG index at the port; the two shifts of alpha, which ``slb_adm_alpha``
       decodes for every PG ahead of the read, also decoded one-hot;
       the change of M, S, H and S + H + G by admission and release group
       *t* - 3, which are on ``cm_*`` and ``rel_cm_*`` in this clock, with
       the change of S shifted; match bits against group *t* - 2 (in A3 and
       on ``rel_rv_*``) and its lengths shifted for the shared room; the
       candidate terms of group *t* - 1 (in A2) and of the lower lanes;
       pool, global headroom and buffer space left in C(*t* + 1)
   * - A2
     - *t* + 1
     - each room as one sum of the reads, the length and the changes of
       group *t* - 3; its range bits; the offset of each PG room by group
       *t* - 2; the take of every subset of the earlier lanes, in carry-save
       form; the candidates; match bits against release group *t* - 1 on
       ``rel_rv_*``; the net change of the buffer total and global headroom
       by group *t* - 2
   * - A3
     - *t* + 2
     - release credits in carry-save form; choice of a candidate by the
       outcome of group *t* - 1; compare with the credit; decision of lanes
       0, 1 and 2; the outcome register is ``cm_*``
   * - A4
     - *t* + 3
     - drop reason from the registered check and buffer total results,
       response register and ``evt_lossless_drop``

A1 takes group *t* - 3 from the commit buses in its own clock, so
``slb_adm`` keeps no copy of either commit bus.

Rooms
~~~~~

.. list-table::
   :header-rows: 1

   * - room
     - value in the lane's view
     - candidate width
   * - minimum
     - MinLimit - M - n
     - 11
   * - shared
     - (F << up) - ((S + n) << down)
     - 18
   * - pool free
     - F - n
     - 11
   * - headroom
     - HeadroomLimit - H - n
     - 11
   * - global headroom
     - GlobalHeadroomSize - GU - n
     - 11
   * - buffer total
     - 32,768 - T - n
     - 11
   * - XOFF level
     - XoffThreshold - 1 - (S + H + G) - n
     - 11

A room passes when it is at or above zero.
The shared test passes when the shared and the pool free rooms both pass.
For alpha = 2^e, up is e and down is zero when e >= 0, and up is zero and
down is -e otherwise, so one expression covers every alpha code.
A1 shifts the reads, the length, the change of S by group *t* - 3 and the
lengths of group *t* - 2, so A2 only scales the release parts of group
*t* - 2, with the one-hot shifts, and the shared room stays a single sum.
The PFC event of a lossless lane charged to shared is the failure of its XOFF
level room.

Lane *k* has 2^(3 + *k*) candidates of each room.
Bits 0 to 2 of the candidate index say whether lanes 0 to 2 of group *t* - 1
landed in the room's bucket, and bit 3 + *j* says the same of lane *j* < *k*
of group *t*.
The bucket that counts is minimum, shared, headroom or global headroom for
those rooms, any bucket for the buffer total, and shared, headroom or global
headroom for the XOFF level.
A lane of another PG or pool has a zero term, so both candidates of its bit
are equal.

A room keeps its exact value at full width until A2 compares it with the
candidate range of 10 bits (17 for shared).
The room at that point leaves out group *t* - 2, which is on the commit buses
in A2.
For the PG rooms that group becomes an offset, the cells its releases drain
from the room less the cells its admissions charge to it, matched in A1.
For the buffer total and global headroom rooms, which do not depend on the
PG, A2 registers the net change by the group, and A3 adds it beside the
credits of release group *t* - 1, so the admission outcome bits of group
*t* - 2 reach neither the rooms nor the candidates of these two.
Inside the range the candidates are the room plus its offset less each
subset of the terms.
The subset sums (the takes) are formed once per set of terms, as a sum and a
carry word, so the minimum, headroom and XOFF level rooms share theirs, as
do the buffer total and global headroom rooms.
A shared term has two words, the length shifted for the pool and for the PG.
A candidate adds the inverted take to the low bits of the room in one 3:2
stage.
The offset, which A2 forms from the commit buses of its own clock and which
arrives last, then passes one more 3:2 stage and the prefix adder alone.
A candidate is one bit wider than the range, so it needs no saturation.
Outside the range, two registered range bits make A3 pass or fail the room
by its sign alone, which no correction can change.
The corrections left out of the room are at most eight admissions (five
earlier lanes and group *t* - 2), 504 cells on a narrow room, and six
releases (groups *t* - 2 and *t* - 1), 378 cells.
In the shared room each of the PG's own cells weighs up to 128 at alpha
1/128, and a cell of the PG in its pool up to 129, which gives 65,016 and
48,762 for a range of 17 bits.

.. list-table:: Registers
   :header-rows: 1

   * - register
     - contents
   * - ``adm_*_limit_a2``, ``adm_xoff_thr_a2``, ``adm_pg_*_a2``
     - thresholds and counters read in A1
   * - ``adm_scale_up_a2``, ``adm_scale_dn_a2``
     - the two shifts of the lane's alpha, one-hot, from the shifts that
       ``slb_adm_alpha`` decodes for every PG
   * - ``adm_delta_*_a2``
     - changes of M, H and S + H + G by group *t* - 3, and the change of S
       shifted down (``adm_delta_shared_dn_a2``)
   * - ``adm_free_a2``, ``adm_free_up_a2``, ``adm_shared_dn_a2``,
       ``adm_cells_dn_a2``
     - free space of the lane's pool, and the shifted operands of the shared
       room
   * - ``adm_cm_*_hit_a2``, ``adm_rel_*_hit_a2``
     - match bits for group *t* - 2
   * - ``adm_cm_term_pool_a2``, ``adm_cm_term_pg_a2``
     - lengths of group *t* - 2 on the same pool or PG, shifted for the
       shared room
   * - ``adm_term_*_a2``
     - candidate terms, the length of each lower lane on the same PG or pool
   * - ``adm_ghdrm_free_a2``, ``adm_total_free_a2``
     - global headroom and buffer space left in C(*t* + 1)
   * - ``adm_cand_*_a3``
     - candidate rooms, 56 per room over the three lanes
   * - ``adm_scale_up_a3``, ``adm_scale_dn_a3``
     - one-hot shifts for the shared credit
   * - ``adm_fits_*_a3``, ``adm_high_*_a3``
     - range and sign of each room
   * - ``adm_rel_*_hit_a3``, ``adm_net_total_a3``, ``adm_net_ghdrm_a3``
     - credit match bits, and the net change of the buffer total and global
       headroom by group *t* - 2, signed
   * - ``adm_take_*_a4``
     - one-hot bucket of each admitted packet; with ``adm_pg_a4`` and the
       other ``*_a4`` registers it is ``cm_*``
   * - ``adm_checked_a4``, ``adm_check_reason_a4``, ``adm_total_ok_a4``
     - result of the length and port checks, and whether the buffer total
       room passed, from which A4 forms the drop reason
   * - ``rsp_*``, ``evt_lossless_drop``
     - response

A3 loop
~~~~~~~

The outcome register ``adm_take_*_a4`` of group *t* - 1 picks a candidate of
each room, and the lane decisions that follow load it again.
The credits come from ``rel_cm_*`` at the start of A3 and are summed while the
candidates are picked.
Each lane is decided in parallel for every outcome of the lanes below it (1,
5 and 25 cases for lanes 0, 1 and 2), with the candidate of each case fixed,
and the real outcomes pick one case.
On the loop, an outcome bit therefore passes a three-level candidate select,
one compare with the credit, the bucket priority and one AND-OR per lower
lane.

Each admission lane gates the release parts with its registered match bits
and compresses them into a sum and a carry word, without a carry chain.
The parts of the shared credit are scaled before that, the pool part up and
the PG part down, with the registered one-hot shifts.
The buffer total and global headroom credits are the same for every lane
and also take in the registered net change by group *t* - 2.
The XOFF level and buffer total credits take the drain of each release lane
added up once beside the commit bus, the sums that A1 also uses, so their
trees have one term per release lane.
``rel_rv_valid`` of the previous clock describes the same release group as
``rel_cm_*``, so the credits read a registered copy of it.

A compare adds the candidate (11 or 18 bits, sign-extended) to the two credit
words in one 3:2 compressor and forms only the carry into the sign bit, by a
parallel prefix of 12 or 19 bits.
The drop reason is not formed in A3.
A3 registers whether the buffer total room passed, and A4 forms the reason
from it, from the registered checks and from the outcome.

Service pool
~~~~~~~~~~~~

``cm_pool`` and ``rv_pool`` are the PG's service pool read in A1.
A PG cannot change pool while a request for it is in the pipeline, because
``pg_busy`` holds it from the clock of the request to its commit.

slb_ecn
-------

``slb_ecn`` marks each release lane from the depth *d* that ``slb_rel``
delivers at *t* + 4.
Its parameters are read from the active bank by ``rel_pre_queue`` at the
presentation clock *t*, like the threshold reads of A1, so a release
presented in the clock after a commit edge is the first to use the new set.
The parameters and the draw then wait in registers for the depth.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - E1
     - *t*
     - 128-to-1 reads of Kmin, Kmax, Pmax and Slope, draw *r* from bits 15:0
       of the lane's LFSR
   * - E2
     - *t* + 1
     - *r* < Pmax, Kmin x Slope reduced to two carry-save rows
   * - E3
     - *t* + 2
     - Kmin x Slope added up
   * - E4
     - *t* + 3
     - none
   * - E5
     - *t* + 4
     - *d* >= Kmin and *d* >= Kmax, the sixteen partial products of
       *d* x Slope and the inverted Kmin x Slope reduced to two rows
   * - E6
     - *t* + 5
     - *r* < *q*, CE register
   * -
     - *t* + 6
     - ``rel_rsp_ce`` beside ``rel_rsp_valid``

The test *r* < min(Pmax, *q*), with *q* = ((*d* - Kmin) x Slope) >> 8, is
split into *r* < Pmax, which needs only the parameters, and *r* < *q*.
The product is taken as *d* x Slope - Kmin x Slope, so that no carry chain
stands in front of the tree in E5, and it is never formed in binary.
E5 keeps it as two carry-save rows, and E6 takes *r* < *q* as the sign of
the rows plus -(*r* + 1) x 2^8 in one carry-propagate sum.
The rows are kept modulo 2^34, which holds every value of a release in the
ramp (from -2^24 to 2^32) with its sign.
A release at or past Kmax is marked whatever the draw.

Each lane's LFSR is a 32-bit register that resets to the lane's seed and, in
every clock with ``ready`` high, loads its value sixteen steps on, through an
unrolled XOR network.

``slb_rel`` does not forward anything for the depth.
C(*t* + 3) holds every admission and release presented before *t*, which is
the view of a release presented at *t* less the earlier lanes of its clock.
R1 adds up the lengths of the earlier lanes on the same queue from the
ports.
R4 reads the queue depth from C(*t* + 3), takes those lengths out and clamps
the result at zero, as the earlier lanes may have emptied the queue.
They take at most 126 cells, so they come off the low seven bits and the
borrow selects the high part.
The read has its own copy of the queue index, reset to ones, so that
synthesis keeps it apart from ``cm_queue`` and the read multiplexers do not
load the commit bus.

slb_egr
-------

``slb_egr`` keeps the TX FIFO credits of every egress queue and port and
drives the eligibility and flush vectors.
The release lanes and the credit-return lanes enter through register
stages of the unit, so the update of clock *c* applies the consumptions
presented at *c* - 1 and the returns presented at *c* - 2.
One ``slb_egr_queue`` per queue sums its own lanes and holds its credits,
the port logic in ``slb_egr`` combines the eight queues of a port into the
shared credit, and ``slb_egr_wd`` runs the PFC watchdog.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - G0
     - *c* - 2
     - register the return lanes
   * - G1
     - *c* - 1
     - lane sums: decode the release lanes at the ports and the registered
       returns, and register CON and RET of every queue (``con_g2``,
       ``ret_g2``)
   * - G2
     - *c*
     - update: returns and consumptions of every queue, the port sums, the
       eligibility and flush terms of *c*, the watchdog step
   * - G3
     - *c* + 1
     - ``eligible``, ``flush`` and ``evt_crd_err`` from the G3 registers
       and the credit registers, ``evt_storm`` from ``slb_egr_wd``

Each lane is decoded once into a port bit and a traffic-class bit, and a
queue ANDs two of them to find its lanes.
The G1 registers are loaded with lanes gated by ``ready``, so no lane
presented while ``ready`` is low reaches an update.
CON and RET are registered on every port, and the enable of the update
clock decides whether they count.

The G2 update of a queue follows the rules of the specification in three
steps.
A return leaves the reserved use U' at U\ :sub:`r` when the borrow covers
it, at zero on a return underflow, and at U\ :sub:`r` + B - RET otherwise,
and the case is decided by the signs of B - RET and U\ :sub:`r` + B - RET.
The borrow w is CON + U' - R clamped to 0..CON, and it is high when
R - U' is negative.
Both of these sums are formed for each of the three cases directly from the
registers and chosen by the case, so w does not wait for U'.
The next U\ :sub:`r` is U', U' + CON or R, chosen by the same signs as w,
and the next B is min(S\ :sub:`p`, B' + w) with S\ :sub:`p` - B' formed
from the registers.
The queue hands the port -x, its repaid count negated, and w.

.. list-table:: Sums of one queue in G2
   :header-rows: 1

   * - sum
     - use
   * - B - RET
     - sign: the borrow covers the return; value: B' in that case
   * - U\ :sub:`r` + B - RET
     - sign: return underflow; value: U' when the borrow does not cover
       the return
   * - R - U\ :sub:`r`, R - (U\ :sub:`r` + B - RET)
     - sign of R - U' in the two cases where U' is not zero
   * - CON + U\ :sub:`r` - R, CON + (U\ :sub:`r` + B - RET) - R, CON - R
     - CON + U' - R in the three cases
   * - U' + CON
     - next U\ :sub:`r` when CON fits the reserved credit
   * - S\ :sub:`p` - B + RET, B' + w, S\ :sub:`p` - B' - w
     - next B and its clamp at S\ :sub:`p`
   * - -RET, -B
     - -x for the port

W does not fit in one clock through its carry chain and the compare with
S\ :sub:`p`, so U\ :sub:`s` is registered before its clamp.
Each port registers max(0, U\ :sub:`s` - X), the eight w of its queues
reduced to two carry-save rows, and S\ :sub:`p`.
In the next clock the sum P of these three registers gives the overrun,
P > S\ :sub:`p`, and U\ :sub:`s` = min(S\ :sub:`p`, P), which is exact for
``shr_used`` in every clock.
The next update forms U\ :sub:`s` - X as one sum of the registered terms
and the -x of the queues, and as S\ :sub:`p` - X after an overrun, so it
does not wait for U\ :sub:`s`.
A disabled port loads zero into all its credit registers, so U\ :sub:`s`
and the overrun are zero, and its underflows are gated.

The eligibility vector is registered as the open term (port enabled, and
not paused or recovering) per queue, and the credit terms are compared
behind the credit registers.
The settings of the update clock are registered as R - RsvThreshold and
S\ :sub:`p` - ShrThreshold, so the reserved term is
R - RsvThreshold - U\ :sub:`r` >= 0 per queue, and the shared term is
S\ :sub:`p` - ShrThreshold - P >= 0 per port, or a registered zero
ShrThreshold, which U\ :sub:`s` always meets.
``evt_crd_err`` is the OR of the registered underflows and the overrun of
every port.
These outputs pass one carry chain between their registers and the ports.

Carry chains are instances of ``slb_prefix_add``, sums of more than two
terms are ``slb_csa`` or ``slb_sum``, and every sum is 15 bits wide
(``SUM_W`` in ``rtl/slb_egr_sums.vh``), which holds every signed value that
it can take.

.. list-table:: Registers
   :header-rows: 1

   * - register
     - width
     - contents
   * - ``egr_ret_valid_g1``, ``egr_ret_port_g1``, ``egr_ret_tc_g1``,
       ``egr_ret_cells_g1``
     - 3 x (1 + 4 + 3 + 8)
     - return lanes, valid gated by ``ready``
   * - ``g_queue[q].u_queue/con_g2``, ``g_queue[q].u_queue/ret_g2``
     - 8 and 10 per queue
     - CON and RET of the next update
   * - ``g_queue[q].u_queue/rsv_used_g2``
     - 12 per queue
     - U\ :sub:`r`, output as ``rsv_used``
   * - ``g_queue[q].u_queue/borrow_g2``
     - 12 per queue
     - B, output as ``borrow``
   * - ``egr_shr_kept_g2``, ``egr_wanted_row_g2``, ``egr_wanted_carry_g2``
     - 3 x 15 per port
     - max(0, U\ :sub:`s` - X) and the rows of W, whose sum is P
   * - ``egr_shr_size_g2``
     - 12 per port
     - S\ :sub:`p` of the last update
   * - ``egr_open_g3``, ``egr_flush_g3``
     - one per queue
     - open term of ``eligible``, and ``flush``
   * - ``egr_uflow_g3``
     - one per port
     - return underflows of an enabled port
   * - ``egr_rsv_room_g3``, ``egr_shr_room_g3``, ``egr_shr_thr_zero_g3``
     - 15, 15 per port, 1
     - R - RsvThreshold, S\ :sub:`p` - ShrThreshold and ShrThreshold = 0
       of the last update
   * - ``u_wd/wd_tick_count_w1``
     - 16
     - tick counter k
   * - ``u_wd/g_queue[q].watch_w1``, ``u_wd/g_queue[q].restore_w1``
     - 16 and 16 per queue
     - watch count n and recovery count m, ``recover`` is m > 0
   * - ``u_wd/wd_storm_w2``
     - one per queue
     - ``evt_storm``

At 16 ports and 8 priorities this is 10,862 flops
(``make synth UNIT=slb_egr``), of which 4,096 are the watchdog counts.

The watchdog has one tick counter for the block.
It gives a tick in a clock with k = 0 and ``ready`` high, then loads
max(WD_TICK, 1) - 1, and otherwise counts down to zero and stays there, so
the clock between the release of the synchronized reset and ``ready`` does
not start a count.
Each queue compares n with WD_LIMIT - 1, which is formed once for all
queues, with WD_LIMIT = 0 treated as a storm at every tick while stalled.
Pause comes from ``pfcrx_paused`` and the depth from ``cnt_q_depth``, both
for the same clock, so ``recover`` and the stall test need no alignment.

Egress scheduler
----------------

The scheduler (``slb_sch_top``) is built from five units that exchange the
buses listed at the end of its interface chapter.
Its widths, encodings and register offsets come from
``rtl/slb_sch_defs.vh``, which every scheduler module includes after its
``NUM_PORTS`` and ``NUM_PRIOS`` parameters.
It shares only the reset synchronizer (``slb_rst_sync``) and one adder
(``slb_prefix_add``) with the engine.
All state is in flops, because every queue's count, deficit and bucket is
read by its port's pick in every clock.

.. list-table:: Scheduler units
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``slb_sch_alloc``
     - 1
     - input stage of the eligibility, flush and report lanes, the walk that
       gives the three grant lanes to the ports' candidates, the grant
       pointer and the grant lane registers
   * - ``slb_sch_port``
     - one per port
     - the candidate register with its eligibility and flush bits, the flush
       and DWRR pointers, and the pick with the DWRR round
   * - ``slb_sch_queue``
     - one per queue
     - count, outstanding count and deficit, the enqueue lanes and the
       acceptance and correction of the report lanes
   * - ``slb_sch_shaper``
     - one per queue and one per port
     - one token bucket
   * - ``slb_sch_csr``
     - 1
     - APB4 slave, settings, statistics (``slb_sch_csr_stat``), the read
       multiplexer (``slb_sch_csr_read``) and the interrupt causes
   * - ``slb_sch_top``
     - 1
     - wiring, the reset synchronizer and ``ready``

Pipeline timing
~~~~~~~~~~~~~~~

The block has one scheduling clock between two register stages.
S1 holds what was presented in the clock before: the eligibility and flush
vectors and the report lanes.
In the scheduling clock, every port picks from the registered queue state
and the S1 bits, the allocator walks the candidates, and every count,
deficit, bucket, candidate and pointer is updated at its end.
S2 holds the grant lanes.
An enqueue enters a count at the end of the clock in which it is presented,
so a packet enqueued at *c* is picked at *c* + 1, issued at *c* + 2 and on
the grant lanes at *c* + 3.

Two loops close in the scheduling clock.
The pick loop runs from the queue and shaper registers through the ready
vectors and the pick to the candidate register and the count.
The allocator loop runs from the candidate registers through the walk to the
free signal of each port, and from there into the candidate register, the
count, the deficit and both buckets.
The queue and shaper units therefore add the terms that the walk decides
(``take``, ``round``, ``issue_normal``, the charges) last.


slb_sch_port
~~~~~~~~~~~~

``slb_sch_port`` holds one port's candidate and its two pointers, and picks
the next candidate.
The pick is formed every clock from registers alone: the queue flags of the
queue unit, the sampled eligibility and flush bits of the input stage and the
conform flags of the shapers.
Whether the port is free is the one input that depends on the allocator's
walk, and it only selects between values that are already formed, so the
pick and the round add nothing to the allocator loop.

From the flags the unit forms five vectors over the port's classes: ready,
flushable, ready strict-priority, ready DWRR in credit and ready DWRR with
credit after a round.
Each step of the pick order has its own one-hot choice, found beside the
others: the first flushable class at or after F, the highest ready
strict-priority class, the first in-credit class at or after W and the first
class with credit after a round at or after W.
A first-at-or-after choice masks the requests below the pointer, finds the
lowest set bit of the masked vector and of the whole vector, and keeps the
masked result when it is not empty.
Every bit of a lowest-bit search is its own reduction over the bits below it,
so the search is two gate levels deep and has no chain through the classes.
A priority select over the four steps then gives the picked class, its kind
and whether it takes two packets.
Whether the port picks at all is the OR of the step flags and of the
after-round vector, so it does not wait for the select.
The step flags also give the round condition, which holds when no queue is
flushable, no strict-priority queue is ready, no DWRR queue is in credit and
some DWRR queue is ready.

The port is free when its candidate is invalid or cancelled, or when it is
issued in full, and the allocator gives this as ``free``.
A free port loads the pick into the candidate register and moves F after a
flush pick and W to the picked class after a DWRR pick.
A port that is not free keeps its candidate, less the packets issued, which
leaves one packet after a split.
``q_take`` and ``q_round`` are the prepared per-class values ANDed with free,
so the queue unit receives them one gate after free.
Each class forms its ``q_take`` from its own one-hot pick bit and its own
``q_count_two`` bit rather than from the picked packet count, whose OR over
the classes would load the path.
``q_round`` is the round condition and the class's ready DWRR bit, both
formed from registers.

The port also keeps the eligibility and flush bits of its candidate's queue
(``cand_elig`` and ``cand_flush``), so the allocator needs no mux by
``cand_tc``.
They are loaded at the same edge as the candidate, from the raw
``egr_eligible`` and ``egr_flush`` slice of the port, selected by the class
that the candidate register will hold: the pick's one-hot when the port is
free and the candidate's own decoded class otherwise.
The raw inputs at *c* - 1 are the sampled bits at *c*, so the two registers
equal e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c) of the candidate's queue.
A port that is not free holds a valid candidate, and a free port with no
pick selects nothing, so both bits are low whenever the candidate is invalid.

The other outputs decode the candidate register.
``q_return`` is the candidate's packets on its class when ``cancel`` is high,
and ``q_issue_normal`` and ``q_issue_discard`` are ``issue_pkts`` on the
candidate's class, split by ``issue_discard``.
``port_charge_bytes`` is the estimate of the candidate's class, selected by
the candidate register and valid whenever ``port_charge_pkts`` is nonzero.
``port_corr`` is, per lane, the OR of the corrections of the port's queues,
because a report lane names one queue and every other queue drives zero on
it.
``pick_tc``, ``pick_pkts`` and ``pick_kind`` show the prepared pick in every
clock and are meaningful only while ``pick_valid`` is high.

.. list-table:: slb_sch_port registers
   :header-rows: 1

   * - register
     - width
     - reset
     - holds
   * - ``port_cand_valid``
     - 1
     - 0
     - v\ :sub:`p`
   * - ``port_cand_tc``
     - PRIO_W
     - 0
     - t\ :sub:`p`
   * - ``port_cand_pkts``
     - 2
     - 0
     - n\ :sub:`p`, zero while the candidate is invalid
   * - ``port_cand_elig``, ``port_cand_flush``
     - 1 each
     - 0
     - e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c) of the candidate's queue, zero
       while the candidate is invalid
   * - ``port_flush_ptr``
     - PRIO_W
     - 0
     - F\ :sub:`p`
   * - ``port_dwrr_ptr``
     - PRIO_W
     - 0
     - W\ :sub:`p`

slb_sch_alloc
~~~~~~~~~~~~~

``slb_sch_alloc`` holds the block's input stage, the grant pointer A and the
grant lane registers, and issues the candidates of every port.
The input stage registers ``egr_eligible`` and ``egr_flush`` as they are
presented, and the report lanes with their valid bits gated by ``ready``.
``err_rpt_zero`` is formed from the registered report lanes, for lanes on a
queue below NUM_QUEUES.

Each port's candidate is checked against ``cand_elig`` and ``cand_flush``
of its port, which are registers of the port and low while the candidate is
invalid.
A candidate whose flush bit is set is issuable as discards, one whose flush
bit is clear and eligibility bit set is issuable as normal grants, and any
other valid candidate is cancelled.
The checks depend only on registers, and ``cancel`` and ``issue_discard``
leave the unit straight from them.
The sampled vectors ``elig_s1`` and ``flush_s1`` are used only by the ports'
picks and by the bound checkers.
``cand_tc`` is used only for the queue number of the grant lanes.

The walk gives each port the number of lanes taken by the ports ahead of it
in the order from A.
A port's demand is its packet count when it is issuable and zero otherwise.
Lane counts are 3-bit thermometers (bit *k* set for more than *k* lanes)
that saturate at three lanes, so the sum of two counts is one complex gate
per bit and the sum is associative.
One Kogge-Stone prefix of these sums runs over a sequence of twice
NUM_PORTS entries: the demands of the ports at or after A in index order,
zero for the others, followed by the demands of the ports below A, zero for
the others.
A port at or after A takes the prefix at the entry before its own in the
first half, and a port below A the prefix at the entry before its own in
the second half, which already holds every port from A to the last.
The walk therefore needs no rotation and no total of the upper ports that
fans out to every port, and its depth is five prefix levels at 16 ports.
The prefix at the last entry is the number of lanes used in the clock.
The lanes through a port are its lanes ahead plus its demand.

From the counts ahead of and through each port follow its issue and the
grant lanes:

* ``free`` is low only for an issuable candidate that finds three lanes
  ahead, or two lanes ahead with two packets, one gate after the count;
* ``issue_pkts`` is zero with three lanes ahead, one when a two-packet
  candidate finds two lanes ahead (a split), and the demand otherwise;
* lane *k* belongs to the port whose count ahead is at most *k* and whose
  count through is above *k*, which is one AND of two thermometer bits;
* the grant queue of a lane is the OR over the ports of the candidate's
  queue number ANDed with that lane bit, and likewise the discard bit, so an
  empty lane registers zero.

The last port that got a lane is the one whose count through changed and
equals the total of the clock.
A moves to that port when it split its candidate and to the next port,
wrapping, when it did not, and stays when no lane was used.
Each port votes its next pointer value when it is the last, and the votes are
ORed, because exactly one port is last.
A is kept as a mask of the ports at or after it (``alloc_ptr_mask``), so
that the walk starts from a register and not from a decode of A.
The votes are ORed as port numbers and the mask is formed from the result
by a compare per bit, because a vote as a mask is a prefix OR that
synthesis builds as a chain.
Bit NUM_PORTS - 1 of the mask is always set.

.. list-table:: slb_sch_alloc registers
   :header-rows: 1

   * - register
     - width
     - reset
     - holds
   * - ``alloc_elig_s1``, ``alloc_flush_s1``
     - NUM_QUEUES each
     - 0
     - e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c)
   * - ``alloc_rpt_valid_s1``
     - 3
     - 0
     - report lanes presented with ``ready`` high
   * - ``alloc_rpt_queue_s1``, ``alloc_rpt_bytes_s1``, ``alloc_rpt_discard_s1``
     - 3 x QUEUE_W, 3 x 14, 3
     - 0
     - fields of the report lanes
   * - ``alloc_ptr_mask``
     - NUM_PORTS
     - all ones
     - bit *i* set when *i* >= A
   * - ``alloc_gnt_valid_s2``, ``alloc_gnt_queue_s2``, ``alloc_gnt_discard_s2``
     - 3, 3 x QUEUE_W, 3
     - 0
     - grant lanes, filled from lane 0

Loop timing
^^^^^^^^^^^

Two loops close in one clock.
The pick loop runs from the queue and shaper registers through the ready
vectors and the pick to the candidate register and ``q_take``.
The allocator loop runs from the candidate registers and their
eligibility and flush bits through the walk to ``free`` and ``issue_pkts``,
and from there to the candidate register, ``q_take``, ``q_round`` and the
charges.
In the second loop the queue and shaper units receive ``q_take``,
``q_round``, ``q_issue_normal`` and ``port_charge_pkts`` late, and their
count, deficit and bucket sums take these terms last.

.. list-table:: Synthesis at 16 x 8, slow corner, 2,083 ps, ideal clock
   :header-rows: 1

   * - run
     - cells
     - worst slack
     - worst path
   * - ``slb_sch_port`` alone
     - 580
     - +228 ps
     - ``q_out_ok`` through the pick to ``q_take``
   * - ``slb_sch_alloc`` alone
     - 1,821
     - +315 ps
     - ``cand_flush`` through the walk to ``alloc_ptr_mask``
   * - ``slb_sch_alloc`` alone, ports
     - 
     - +416 ps
     - ``cand_flush`` through the walk to ``free``
   * - whole block, allocator loop
     - 793 and 16 x 102
     - -11 ps
     - ``alloc_ptr_mask`` through the walk to a queue bucket

The unit rows come from ``make synth BLOCK=sch UNIT=slb_sch_port`` and
``make synth BLOCK=sch UNIT=slb_sch_alloc``, and the last from
``make synth BLOCK=sch``, whose cell counts are those of the allocator and
of each port after optimization across the unit borders.
A unit alone is timed with the port budgets of the block's constraints, 20
percent of the clock at each input and output.
The report's estimate of the layout leaves ``slb_sch_alloc`` 328 ps on the
path from ``cand_flush`` to ``free`` and ``slb_sch_port`` 174 ps on the path
from ``port_conform`` to ``q_take``.
In the whole block the allocator loop still misses by 11 ps before repair,
at a queue bucket, and the block's worst paths (down to -188 ps) are the
report, enqueue and setting paths inside the queue and shaper units.

slb_sch_queue
~~~~~~~~~~~~~

``slb_sch_queue`` holds the state of one queue and forms its updates in the
clock that the rules give, with no stage of its own.
The top places one instance per queue, with ``QUEUE_INDEX`` set to the queue
number, and every instance sees all enqueue and report lanes.
A lane is on the queue when its queue field equals ``QUEUE_INDEX``, so a lane
whose index is not below ``NUM_QUEUES`` matches no instance.
Enqueue lanes count only while ``ready`` is high, and the report lanes arrive
already qualified by ``ready`` from the input stage of ``slb_sch_alloc``.

.. list-table:: slb_sch_queue registers
   :header-rows: 1

   * - register
     - width
     - reset
     - contents
   * - ``queue_count``
     - COUNT_W (16)
     - 0
     - N\ :sub:`q`, packets neither in a candidate nor granted
   * - ``queue_outstanding``
     - OUT_W (7)
     - 0
     - O\ :sub:`q`, grants not yet answered by an accepted report
   * - ``queue_deficit``
     - DEFICIT_W (24), two's complement
     - 0
     - D\ :sub:`q`

The count takes the enqueues on the queue, ``give_back`` and ``take`` in a
5-bit sum with the low three bits of the count.
The change is -2 to +5, so that sum gives the low three bits of the new count
and a carry or a borrow, which selects the upper 13 bits from the register's
own copies plus one, minus one or unchanged.
The enqueue ports therefore reach the count through a 5-bit adder alone.
The overflow is found from the same low sum and whether the upper 13 bits are
all ones, and it selects 65,535 and raises ``err_enq_full``.
Packets returned by a cancel count as well, so a return that would carry the
count past 65,535 is also an overflow event.

Report lanes are accepted by a flat test.
Lane *l* is accepted when it is on the queue and the number of lower lanes on
the queue is below O\ :sub:`q`, which equals the lane-order rule because the
accepted lanes are always the first O\ :sub:`q` hits.
The three compares (O\ :sub:`q` above 0, 1 and 2) come from the register.
``err_rpt_unexpected`` is the OR of the lanes that are on the queue but not
accepted.
An accepted lane with ``rpt_discard_s1`` low is a normal report.
Its ``rpt_corr`` field is bytes plus overhead less the estimate, in 16 bits,
and every other lane's field is zero.
``stat_bytes`` is the sum of the bytes of the normal reports.

The deficit update is one expression:

   D + r x quantum + k x estimate - m x estimate - k x overhead - b0 - b1 - b2

Here r is ``round``, m is ``issue_normal``, k is the number of normal
reports, and b\ :sub:`i` are the bytes of the normal reports, zero on other
lanes.
The sum is exact in 25 bits.
It is not formed from ``rpt_corr``, because synthesis ends an adder tree at
every sum that another unit reads, and the corrections would then be a second
carry chain in front of the update.
Written this way, synthesis builds one adder tree for the whole update and
places the late ``round`` and ``issue_normal`` terms by their arrival.
The result saturates when bits 24 and 23 differ.
The next value is zero when ``cfg_dwrr`` is low, min(D, 0) when the queue is
idle (count, outstanding count and ``cand_pkts`` all zero), and the saturated
sum otherwise.
An idle queue can have no round, grant or accepted report in the same clock,
so the idle value drops no term.

The flags read only the registers and the settings.
``count_nz`` and ``count_two`` are ORs of the count bits, ``out_ok`` is the
top bit of O\ :sub:`q` clear (OUT_LIMIT is 64), ``in_credit`` is D above
zero, and ``credit_after_round`` compares D + quantum with zero in 25 bits.

slb_sch_shaper
~~~~~~~~~~~~~~

``slb_sch_shaper`` is one token bucket.
The top places one per queue, charged by the queue's own grants and
corrections, and one per port, charged by the port's normal grants
(``port_charge_pkts`` and ``port_charge_bytes``) and its lanes of
``port_corr``.

.. list-table:: slb_sch_shaper register
   :header-rows: 1

   * - register
     - width
     - reset
     - contents
   * - ``shaper_bucket``
     - BUCKET_W (38), two's complement, 16 fraction bits
     - BURST_RESET x 2\ :sup:`16`
     - the bucket

The refill and the charges are added in two parts.
The 16 fraction bits take the fraction of the rate alone, because grants and
corrections are whole bytes.
The 22 whole-byte bits take the whole part of the rate, the carry out of the
fraction, ``charge_pkts`` x ``charge_bytes`` and the three corrections, in a
23-bit sum that is exact.
The result is capped at BURST x 2\ :sup:`16` when the whole part exceeds
BURST, or equals it with a fraction that is not zero.
The fraction is tested for zero from the operands, without its carries: a sum
of two words is zero when every bit of a ^ b equals a | b of the bit below
(bit 0 compares with zero).
With that test the cap compare waits only for the whole-byte sum.
The floor is taken when the top two bits of the 23-bit sum are 10 (below
-2\ :sup:`21` bytes), and the bucket is then -2\ :sup:`37`.
A disabled shaper loads BURST x 2\ :sup:`16`, so it is full in every clock
after a clock in which it was disabled.

``conform`` is high when ``cfg_enable`` is low or the whole 38-bit bucket is
above zero, so a bucket of a fraction of a byte conforms while Q_BUCKET and
PORT_BUCKET read zero.

slb_sch_csr
~~~~~~~~~~~

``slb_sch_csr`` is the scheduler's APB4 slave.
It holds every setting, the three statistics of each queue and the interrupt
causes, and reads the state of the other units for the read-only views.
The ``cfg_*`` outputs are the register flops themselves, so a write that
completes at *w* is seen by the other units from *w* + 1.
The read multiplexer is in ``slb_sch_csr_read`` and one statistic with its
write port is ``slb_sch_csr_stat``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``slb_sch_csr``
     - address decode, transfer flops, OVERHEAD, INT_STATUS, INT_ENABLE, the
       per-port and per-queue settings, write enables, the 384 statistics
   * - ``slb_sch_csr_read``
     - one-hot AND-OR select of every port and queue field, word select,
       and the adder that completes a statistic read
   * - ``slb_sch_csr_stat``
     - one 32-bit statistic, its held events and its byte write port

An APB transfer takes three clocks at the slave.

.. list-table::
   :header-rows: 1

   * - clock
     - work
   * - setup
     - decode ``paddr`` and register the decode: a one-hot word of the
       global registers, block selects, one-hot port and queue indexes, the
       word within the port or queue and the statistic kind
   * - first access
     - select the read word from the registered decode and register it
       with ``pslverr``; for a write, merge the written bytes of a setting
       with the value read and register the merged word and the strobes
   * - completing
     - ``pready`` high; settings load whole fields from the merged word,
       statistics merge their bytes, INT_STATUS clears and STAT_CLEAR take
       effect at the edge that ends the clock
   * - next
     - the new value is on ``cfg_*`` and is used by the rules

The decode flops load at every edge, so in the first access clock they hold
the decode of the setup clock, where APB already presents the address, and
in the completing clock they still hold it.
No path runs from ``paddr`` through the read multiplexer.
The slave therefore relies on the setup phase that APB requires: an access
phase must follow a clock with the same address on ``paddr``.
A transfer held through a reset meets this, because ``ready`` rises at least
one clock after the synchronized reset is released.
A transfer starts only while ``ready`` is high, and ``pready`` is gated with
``ready``.
The write enables start at the transfer flops alone, because ``ready`` falls
only with the reset, which clears them.

The read multiplexer selects each field over the 128 queues (or 16 ports)
with the registered one-hot index, and then the word by its registered code,
so 11 queue fields, 4 port fields and the global words meet in one AND-OR
behind flops.
PORT_BUCKET and Q_BUCKET take bits 37:16 of the bucket and Q_DEFICIT the
whole deficit, sign-extended to 32 bits.
A write to a setting loads whole fields because the first access clock has
already merged its bytes with the value read, and no other write can change
the register between that clock and the completing one.
The minimum quantum (256) and estimate (1) are applied once, on the merged
word in the completing clock, so a resulting field below the minimum loads
the minimum.

Statistics
^^^^^^^^^^

Each statistic holds a 32-bit count C and a held event value H, loaded at
every edge with the events of the clock (0 to 2 grants, or up to 49,149
reported bytes), so the statistic is C + H.
C takes C + H at every edge, and a read adds the H of the selected statistic
to its C after the multiplexer, in one adder for the whole block.
An event at *e* is in H from *e* + 1 and in C from *e* + 2, and a read whose
first access clock is *c* returns the events up to *c* - 1.
The late event buses of the queue and port units end at the H flops, and
each counter's adder starts at flops.
The held values add 2,560 flops at the full size and take the adder of
every statistic off the event paths.

The low bits add H, and the upper bits choose between themselves and their
increment on the carry out of the low bits.
The increment carries a ``keep`` attribute, because synthesis otherwise
chains it behind the carry.

A statistic write at *w* replaces the strobed bytes of C + H at the edge
that ends *w*, and the events of *w* arrive in H at that edge, so the
statistic at *w* + 1 is the written bytes, the other bytes as they were at
*w*, and the events of *w* on top.
STAT_CLEAR loads zero into every byte of every statistic in the same way.
The byte selects start at the transfer flops, after the adder.

Interrupts
^^^^^^^^^^

INT_STATUS takes the OR of the events of a clock at the edge that ends it,
after the W1C clear of that clock, so an event in the clearing clock keeps
its cause.
Cause 0 is the OR of ``ev_enq_full``, cause 1 the OR of
``ev_rpt_unexpected`` and cause 2 ``ev_rpt_zero``, whose bus timing is
already the event clock.
``irq`` is the AND-OR of the INT_STATUS and INT_ENABLE flops, with no flop of
its own.

Size
^^^^

At the full size the unit holds 25,541 flops: 12,288 for the statistics,
2,560 for the held events, 10,448 for the settings, 160 for the registered
decode and the rest for the transfer and the global registers.

``make synth BLOCK=sch UNIT=slb_sch_csr`` gives 116,350 cells, of which
65,077 are the 384 statistics, and meets 2.083 ns before repair, with an
ideal clock and wires by fan-out.
The worst path is a held byte event through the low adder of a REPORT_BYTES
statistic, at +349 ps, and the read path from the one-hot queue index
through the statistic adder to the read data has +453 ps.
The layout estimate of the same run leaves 27 ps on that read path.
