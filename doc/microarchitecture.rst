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
   * - ``slb_adm``
     - three admission lanes, stages A1 to A4
   * - ``slb_rel``
     - three release lanes, stages R1 to R4 and the response delay
   * - ``slb_ecn``
     - per-lane draw LFSRs, ECN parameter reads and the CE mark of each
       release
   * - ``slb_ecn_csa``
     - three-to-two carry-save tree of the ECN products
   * - ``slb_adm_*``
     - the admission stages and their adder trees, listed in the slb_adm
       section
   * - ``slb_cnt``
     - counter file, PG service pools, watermarks
   * - ``slb_qtick``
     - fractional quantum tick, one for every port
   * - ``slb_pfctx``
     - PG hysteresis and per-port PFC request channels
   * - ``slb_pfcrx``
     - MAC Control frame parser and the pause timer of every egress queue
   * - ``slb_egr``
     - TX FIFO credits, eligibility and flush vectors, PFC watchdog
   * - ``slb_egr_queue``
     - credit registers and update of one egress queue
   * - ``slb_egr_wd``
     - watchdog tick, watch and recovery counts of every egress queue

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
       qcells)
     - the cells drained by the release group presented at c - 3, per part;
       valid for a release with a good length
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
   * - ``tick_yield``, ``tick_phase``
     - quanta yielded by the block's accumulator in c, and its phase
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
INT_STATUS takes the OR of the interrupt events seen in a clock at the edge
that ends it, after the W1C clear of that clock, so a cause raised in the
clearing clock stays latched.
``irq`` is the AND-OR of the INT_STATUS and INT_ENABLE flops, with no flop of
its own.

The read multiplexers for the shadow bank, the active bank, the ECN banks and
the counter file are each 128 words deep at the full size and are placed in the first
access clock, behind the input delay of ``paddr``.

slb_cnt
-------

``slb_cnt`` holds the committed state C(c) in flops, and every output is a
flop output.
Each PG has five 16-bit counters (minimum, shared, headroom, global headroom
and level) and the service pool it follows.
The level counter takes the same deltas as S, H and G, so PFC transmit
compares a register with its thresholds instead of a sum.

The commit buses of clock *c* are added at the edge that ends *c*.
Each lane index is decoded once, in two halves, and each lane's cells are
split by bucket before they fan out to the entries.
An entry sees up to three added and three subtracted 6-bit terms.
Its update is written as one sum of the counter and the six terms, which
synthesis builds as a carry-save tree with a single 16-bit carry-propagate
add.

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
     - ``shared`` + ``hdrm`` + ``ghdrm``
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
     - ``min`` + ``shared`` + ``hdrm`` + ``ghdrm``

The parts of one release add up to at most its length, so the per-lane sums
of release parts are formed in 6 bits.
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
     - refresh counter in quanta, loaded with PauseTime / 2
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
``tick_yield`` comes from the accumulator adder of ``slb_qtick`` late in the
clock, so the refresh counter is counted down for each of the four possible
yields in advance and the yield only selects one of them.

Each PG has two 16-bit magnitude comparators, which compare the registered
level counter with the threshold registers.
They feed only the PG's own state and offer logic, and neither lies on the
path of ``tick_yield`` or ``pfc_req_ready``.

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
       depth from C(*t*)
   * - R2
     - *t* + 1
     - left of each span from the reads, plus the admission groups *t* - 3
       and *t* - 2, less the release groups *t* - 3 and *t* - 2 and the
       earlier lanes; match bits against admission group *t* - 1
       (``adm_rv_*``) and release group *t* - 1 (``rv_*``)
   * - R3
     - *t* + 2
     - add the matched charges of admission group *t* - 1 (``adm_cm_*``),
       take out the matched span drains of release group *t* - 1, clamp
       each span to the length, split the parts
   * - R4
     - *t* + 3
     - ``cm_*`` to the counter file; span drains kept one more clock for
       forwarding
   * -
     - *t* + 6
     - ``rsp_valid`` and ``rsp_uflow`` after a three-clock delay line

R3 feeds its own next clock through the span drains of release group
*t* - 1, which are registers of their own beside ``cm_*``.
The loop is a 10-bit sum of seven terms (left, three admission charges and
three release drains) and a clamp against the length.
The subtractions that form the ``cm_*`` parts are outside the loop.

The reads saturate at 1023 cells and left at 255 cells.
The groups in flight move a span by at most 378 cells in R2 and 189 cells in
R3, and the earlier lanes take at most 126, so a saturated value still
drains the whole packet and the response is unchanged.
R2 also registers left less the lane's length, saturated at 192, so R3 finds
both clamp conditions from sign bits.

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
The release credits of A3 stay in carry-save form, and the carry chains on
the longest paths of A2 and A3 (the candidates, the range bits of the shared
room and the compares) are parallel prefixes, because synthesis maps a plain
two-operand add as a ripple chain.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - A1
     - *t*
     - length and port checks; reads of the thresholds and of C(*t*) by the
       PG index at the port; the two shifts of alpha, also decoded one-hot;
       the change of M, S, H and S + H + G by admission and release group
       *t* - 3, which are on ``cm_*`` and ``rel_cm_*`` in this clock, with
       the change of S shifted; match bits against group *t* - 2 (in A3 and
       on ``rel_rv_*``) and its lengths shifted for the shared room; the
       candidate terms of group *t* - 1 (in A2) and of the lower lanes;
       pool, global headroom and buffer space left in C(*t* + 1)
   * - A2
     - *t* + 1
     - each room as one sum of the reads, the length and the changes of
       groups *t* - 3 and *t* - 2; its range bits; the take of every subset
       of the earlier lanes; its candidates; match bits against release
       group *t* - 1 on ``rel_rv_*``; the parts of release group *t* - 2 for
       the buffer total and global headroom credits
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
Inside the range the candidates are the room less each subset of the terms.
The subset sums (the takes) are formed once per set of terms, so the
minimum, headroom and XOFF level rooms share theirs, as do the buffer total
and global headroom rooms.
A candidate is the low bits of the room less its take by a prefix
subtractor, and it is one bit wider than the range, so it needs no
saturation.
Outside the range, two registered range bits make A3 pass or fail the room
by its sign alone, which no correction can change.
The range bits of the shared room, the widest sum, come from a carry-save
tree and a prefix adder of their own, while its candidates take the low bits
of the plain sum.
Five earlier admissions take at most 315 cells off a narrow room, and the
credits give back at most 189 on a PG room and 378 on the buffer total and
global headroom rooms, which also carry release group *t* - 2.
In the shared room each of the PG's own cells weighs up to 128 at alpha
1/128, which gives 40,635 and 24,381 for a range of 17 bits.

.. list-table:: Registers
   :header-rows: 1

   * - register
     - contents
   * - ``adm_*_limit_a2``, ``adm_xoff_thr_a2``, ``adm_pg_*_a2``
     - thresholds and counters read in A1
   * - ``adm_scale_up_a2``, ``adm_scale_dn_a2``
     - the two shifts of the lane's alpha, one-hot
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
   * - ``adm_rel_*_hit_a3``, ``adm_rel_total_a3``, ``adm_rel_ghdrm_a3``
     - credit match bits, and the parts of release group *t* - 2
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
and also take in the registered parts of release group *t* - 2.
For the buffer total, each release lane's four parts are compressed before
its valid bit gates them.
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
registers the eligibility and flush vectors.
It takes the release and credit-return lanes straight from the top-level
ports.
One ``slb_egr_queue`` per queue holds that queue's credits and applies its
update, the port logic in ``slb_egr`` itself combines the eight queues of a
port into the shared credit, and ``slb_egr_wd`` runs the PFC watchdog.

.. list-table::
   :header-rows: 1

   * - stage
     - clock
     - work
   * - G0
     - *c* - 1
     - decode the return lanes presented at *c* - 1 and sum them per queue
       into ``ret_g1``
   * - G1
     - *c*
     - apply ``ret_g1`` and the consumptions presented at *c* to the credit
       registers, form the eligibility, flush and credit error terms, step
       the watchdog
   * - G2
     - *c* + 1
     - ``eligible``, ``flush`` and ``evt_crd_err`` registers, ``evt_storm``
       from ``slb_egr_wd``

The consumptions of clock *c* come from ports that carry an input delay of
20 percent of the clock, and they must reach both the credit registers and
the eligibility vector of *c* + 1.
The work on the state registers is therefore done first and in parallel.
A queue's return falls in one of three cases: it is covered by the borrow,
it reaches into the reserved use, or it exceeds both (a return underflow).
The case bits come from two sums of the registers alone (B - RET and
U\ :sub:`r` + B - RET), and they select U' and B', the credits after the
return, before the settings are added in.
The lane lengths are then decoded per queue and kept as two carry-save rows
of CON, which enter the last compressions of every sum that needs them.

.. list-table:: Sums of one queue in G1
   :header-rows: 1

   * - sum
     - use
   * - R - U'
     - sign gives R < U', and saturated to 8 bits it is avail, the
       reserved credit that CON can still take
   * - CON - avail
     - below zero CON fits the reserved credit, otherwise the value is w,
       the cells borrowed (at zero both cases give the same credits, so
       only the sign is tested)
   * - U' + CON
     - next U\ :sub:`r` when CON fits, otherwise max(U', R)
   * - B' + w and S\ :sub:`p` - B' - w
     - next B, clamped at S\ :sub:`p`
   * - R - RsvThreshold - U' - CON
     - reserved part of the eligibility test, with a zero RsvThreshold
       passing whenever R >= U'

The port sums the eight ``repaid`` values (x) of its queues and the eight
``spill`` values (w) as carry-save rows.
The base, max(0, U\ :sub:`s` - X), comes from registers and settings only,
and so do S\ :sub:`p` - base and S\ :sub:`p` - ShrThreshold - base, which
are formed as single rows.
The two rows of W then meet one compression with each of them and with the
base, which gives the overrun test, the shared part of the eligibility test
and the next U\ :sub:`s`.
Every carry chain on these paths is a parallel prefix, because synthesis
builds a plain add as a ripple chain.
The sums are formed 15 bits wide, which holds every signed value that they
can take.

A port that is disabled in *c* loads zero into all its credit registers and
gates its errors, so its consumptions and returns have no effect.
``ret_g1`` is loaded on every port, and the enable of the clock in which a
return is applied decides whether it counts.

.. list-table:: Registers
   :header-rows: 1

   * - register
     - width
     - contents
   * - ``g_queue[q].u_queue/rsv_used_g1``
     - 12 per queue
     - U\ :sub:`r`, output as ``rsv_used``
   * - ``g_queue[q].u_queue/borrow_g1``
     - 12 per queue
     - B, output as ``borrow``
   * - ``g_queue[q].u_queue/ret_g1``
     - 10 per queue
     - returns presented in the previous clock, up to 3 x 255 cells
   * - ``egr_shr_used_g1``
     - 12 per port
     - U\ :sub:`s`, output as ``shr_used``
   * - ``egr_eligible_g2``, ``egr_flush_g2``
     - one per queue
     - ``eligible`` and ``flush``
   * - ``egr_crd_err_g2``
     - 1
     - ``evt_crd_err``
   * - ``u_wd/wd_tick_count_w1``
     - 16
     - tick counter k
   * - ``u_wd/g_queue[q].watch_w1``, ``u_wd/g_queue[q].restore_w1``
     - 16 and 16 per queue
     - watch count n and recovery count m, ``recover`` is m > 0
   * - ``u_wd/wd_storm_w2``
     - one per queue
     - ``evt_storm``

At 16 ports and 8 priorities this is about 9,000 flops, of which 4,096 are
the watchdog counts.

The watchdog has one tick counter for the block.
It gives a tick in a clock with k = 0 and ``ready`` high, then loads
max(WD_TICK, 1) - 1, and otherwise counts down to zero and stays there, so
the clock between the release of the synchronized reset and ``ready`` does
not start a count.
Each queue compares n with WD_LIMIT - 1, which is formed once for all
queues, with WD_LIMIT = 0 treated as a storm at every tick while stalled.
Pause comes from ``pfcrx_paused`` and the depth from ``cnt_q_depth``, both
for the same clock, so ``recover`` and the stall test need no alignment.
