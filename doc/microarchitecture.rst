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
   * - ``slb_adm``
     - three admission lanes, stages A1 to A4
   * - ``slb_rel``
     - three release lanes, stages R1 to R4 and the response delay
   * - ``slb_cnt``
     - counter file, PG service pools, watermarks
   * - ``slb_qtick``
     - per-port fractional quantum tick
   * - ``slb_pfctx``
     - PG hysteresis and per-port PFC request channels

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
     - quanta yielded by each port's accumulator in c, and its phase

The A2 stages forward from the commit buses: group t - 2 is on the bus at
t + 1, and group t - 3 was on it at t, so each pipeline keeps a one-clock
copy of the other's commit bus.
A3 and R3 match their lanes against the other pipeline's resolving group in
A2 or R2, from its ``rv`` bus, and pick or add the registered commits in the
next clock.

slb_csr
-------

``slb_csr`` is the APB4 slave and holds every register of the block.
The per-PG threshold banks are in ``slb_csr_bank``, which contains one shadow
and one active flop set per PG and nothing else.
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
enables of the roughly 18,000 bank flops start at flops rather than at the APB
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

The read multiplexers for the shadow bank, the active bank and the counter
file are each 128 words deep at the full size and are placed in the first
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
