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
     - APB4 slave, shadow and active threshold banks, global settings,
       interrupts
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
   * - ``rel_rv_*`` (valid, pg, pool, queue)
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
