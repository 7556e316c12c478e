Slothbear-PFC interface specification
=====================================

Slothbear-PFC is the admission and flow-control engine of one switch pipe.
For every packet it decides whether the cells are charged to the PG minimum,
the shared pool, PG headroom or the global headroom pool, or are dropped.
It keeps the buffer counters, raises and refreshes PFC XOFF and XON requests
toward the MACs, and answers releases by draining the counters again.
On the egress side it obeys the PFC and PAUSE frames that the MACs receive,
keeps the credits of each MAC's TX FIFO, and tells the egress scheduler which
queues may send and which must be flushed.
This document specifies what is seen at the ports and registers.
It is the reference for the transaction-level model and the tests.

The block is parameterized by ``NUM_PORTS`` (default 16) and ``NUM_PRIOS``
(default 8).
A priority group (PG) is an ingress port and priority, with index
``pg = port * NUM_PRIOS + prio``.
An egress queue is an egress port and traffic class, with index
``queue = port * NUM_PRIOS + tc``.
The traffic class is the egress priority.
The buffer holds 32,768 cells (``BUFFER_CELLS``), and every counter is
16 bits wide.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``.
A clock *c* is the period between two rising edges.
An input is *presented at c* when it is sampled at the edge that ends *c*.
An output *at c* is the value it holds during *c*.

The release of ``rst_n`` is synchronized by two flops.
``ready`` is low while ``rst_n`` is asserted and for the two clocks after the
clock in which its release is sampled, and is high from the third.
The first clock with ``ready`` high is a normal clock: requests presented in
it are taken.

While ``ready`` is low the block takes no admission, release or credit-return
lane, holds ``rx_tready`` low, drives every ``pfc_req_valid``,
``egr_eligible`` and ``egr_flush`` bit low, gives no response on any lane,
and holds ``pready`` low, so an APB transfer waits.
A transfer in progress when ``rst_n`` is asserted is abandoned and changes
nothing, and the master starts it again after ``ready`` rises.
A master that holds ``psel`` and ``penable`` high through the reset starts a
new transfer, whose first access clock is the first clock with ``ready``
high.
Reset clears every counter, watermark, statistic, credit, PG state, timer and
pending request, drops a MAC Control frame partly received, and sets every
register to its reset value.
Requests in flight when reset is asserted get no response.

Because the counters and credits restart at zero, the packet buffer and the
MACs' TX FIFOs must be reset or emptied with the engine, and no credit return
may be outstanding once ``ready`` rises.
Otherwise the counters no longer match the buffer, and the returns of cells
sent before the reset repay new consumption.
The pause timers restart with the engine as well, so a class that its
partner had paused can send until the partner's next frame.

The block has one clock domain, so a reset of the block is the only reset.

Top-level ports
---------------

Lane fields are packed by lane: field *f* of lane *k* is
``f[k*W +: W]``, where *W* is the field width.
Per-port and per-queue vectors are packed the same way by index.
Every lane is independent, and all three lanes may be valid in every clock.

.. list-table:: Admission lanes
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``adm_req_valid``
     - in
     - 3
     - request on the lane
   * - ``adm_req_in_port``
     - in
     - 3 x PORT_W
     - ingress port
   * - ``adm_req_prio``
     - in
     - 3 x PRIO_W
     - ingress priority, which selects the PG
   * - ``adm_req_eg_port``
     - in
     - 3 x PORT_W
     - egress port
   * - ``adm_req_tc``
     - in
     - 3 x PRIO_W
     - traffic class, which selects the egress queue
   * - ``adm_req_cells``
     - in
     - 3 x 8
     - length in cells, 1 to 63 are valid
   * - ``adm_rsp_valid``
     - out
     - 3
     - response, exactly 4 clocks after the request on the same lane
   * - ``adm_rsp_admit``
     - out
     - 3
     - the packet is admitted
   * - ``adm_rsp_bucket``
     - out
     - 3 x 2
     - bucket charged when admitted, 0 when dropped
   * - ``adm_rsp_reason``
     - out
     - 3 x 3
     - drop reason, 0 when admitted

.. list-table:: Release lanes
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``rel_req_valid``
     - in
     - 3
     - release on the lane
   * - ``rel_req_in_port``, ``rel_req_prio``
     - in
     - 3 x PORT_W, 3 x PRIO_W
     - the PG the packet was charged to
   * - ``rel_req_eg_port``, ``rel_req_tc``
     - in
     - 3 x PORT_W, 3 x PRIO_W
     - the egress queue the packet leaves
   * - ``rel_req_cells``
     - in
     - 3 x 8
     - length in cells, 1 to 63 are valid
   * - ``rel_req_ect``
     - in
     - 3
     - the packet is ECN capable
   * - ``rel_req_discard``
     - in
     - 3
     - the packet is discarded, not transmitted
   * - ``rel_rsp_valid``
     - out
     - 3
     - response, exactly 6 clocks after the release on the same lane
   * - ``rel_rsp_ce``
     - out
     - 3
     - mark the packet CE
   * - ``rel_rsp_uflow``
     - out
     - 3
     - the release drained less than its length, or had a bad length

.. list-table:: Credit returns, MAC Control receive, PFC requests and eligibility
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``crd_ret_valid``, ``crd_ret_port``, ``crd_ret_tc``, ``crd_ret_cells``
     - in
     - 3, 3 x PORT_W, 3 x PRIO_W, 3 x 8
     - TX FIFO credit returns, cells 0 to 255
   * - ``rx_tvalid``, ``rx_tdata``, ``rx_tkeep``, ``rx_tlast``
     - in
     - 1, 64, 8, 1
     - AXI4-Stream of MAC Control frames
   * - ``rx_tuser``
     - in
     - PORT_W + 1
     - receiving port in the low bits, bad-frame flag in the top bit
   * - ``rx_tready``
     - out
     - 1
     - equal to ``ready``
   * - ``pfc_req_valid``
     - out
     - NUM_PORTS
     - a PFC frame is requested on the port
   * - ``pfc_req_ready``
     - in
     - NUM_PORTS
     - the MAC takes the request in this clock
   * - ``pfc_req_cev``
     - out
     - NUM_PORTS x NUM_PRIOS
     - class-enable vector of the frame
   * - ``pfc_req_time``
     - out
     - NUM_PORTS x NUM_PRIOS x 16
     - time of each class in quanta, class *i* of port *p* at
       ``[(p*NUM_PRIOS+i)*16 +: 16]``
   * - ``egr_eligible``
     - out
     - NUM_QUEUES
     - the queue may transmit
   * - ``egr_flush``
     - out
     - NUM_QUEUES
     - the queue's packets must leave as discard releases

.. list-table:: APB4 slave and status
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``, ``pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 completion
   * - ``ready``
     - out
     - 1
     - the block is out of reset
   * - ``irq``
     - out
     - 1
     - an enabled interrupt cause is latched

.. list-table:: Encodings
   :header-rows: 1

   * - field
     - value
     - meaning
   * - bucket
     - 0, 1, 2, 3
     - PG minimum, shared pool, PG headroom, global headroom
   * - reason
     - 0
     - admitted
   * - reason
     - 1
     - bad length (0 or above 63 cells)
   * - reason
     - 2
     - ingress port disabled
   * - reason
     - 3
     - buffer full
   * - reason
     - 4
     - lossy PG over its limits
   * - reason
     - 5
     - lossless PG over headroom and global headroom
   * - receive mode
     - 0, 1, 2, 3
     - off, PAUSE, PFC, off
   * - reject reason
     - 1
     - bad-frame flag
   * - reject reason
     - 2
     - length other than 60 bytes
   * - reject reason
     - 3
     - destination address other than 01-80-C2-00-00-01
   * - reject reason
     - 4
     - EtherType other than 0x8808
   * - reject reason
     - 5
     - opcode other than 0x0101 (PFC) and 0x0001 (PAUSE)
   * - reject reason
     - 6
     - opcode not taken by the port's receive mode, or port disabled

Processing order
----------------

The block behaves as if it handled one clock at a time.
At each clock it takes the state left by all earlier clocks and resolves the
admission lanes in lane order, so lane 1 sees the charge of lane 0 and lane 2
sees both.
It resolves the release lanes in lane order on the same starting state.
Admissions and releases presented in the same clock do not see each other.
Both sets of changes are then applied.
Every admission and release sees every admission and release presented in any
earlier clock, although its effect on the counters is still in the pipeline.

The *view* of a lane is this state: the effect of every request of earlier
clocks, plus the earlier lanes of its own kind in its own clock.
The rules below are stated on the view.

The *committed state* at clock *c*, written C(c), is the effect of every
admission and release presented at clocks up to *c - 4*.
It is what the counter registers read over APB show, and what PFC transmit
compares with its thresholds.

Admission
---------

A request presented at *t* is answered on the same lane at *t + 4*.
The checks run in this order, and the first that applies decides:

1. A length of 0 or above 63 is dropped with reason 1.
2. A request whose ingress port is disabled is dropped with reason 2.
3. A request for which T + n would exceed 32,768 is dropped with reason 3,
   where T is the buffer total in the view and n the length.
4. The packet is charged whole to the first bucket that takes it, in the
   order of the table below.
5. Otherwise it is dropped with reason 4 on a lossy PG and 5 on a lossless PG.

A dropped request charges nothing.

.. list-table:: Charging
   :header-rows: 1

   * - order
     - bucket
     - takes the packet when
     - lossy PG
   * - 1
     - PG minimum
     - M + n <= MinLimit
     - yes
   * - 2
     - shared
     - n <= F and S + n <= alpha x F
     - yes
   * - 3
     - PG headroom
     - H + n <= HeadroomLimit
     - no
   * - 4
     - global headroom
     - GU + n <= GlobalHeadroomSize
     - no

M, S, H and G are the PG's minimum, shared, headroom and global-headroom
counters in the view.
U is the shared count of the PG's service pool, F = PoolSize - U is the
pool's free space (negative when a pool size was lowered below its use), and
GU is the use of the global headroom pool.
The thresholds, limits and sizes are those active at the clock the request is
presented.

Alpha is 2^e with e = a - 7, where a is the 4-bit alpha code of the PG.
Codes 0 to 10 give alpha 1/128 to 8, and codes 11 to 15 act as 10.
The shared test is exact, with no rounding:

* for e >= 0: n <= F and (S + n) <= F x 2^e
* for e < 0: n <= F and (S + n) x 2^(-e) <= F

An admitted packet adds n to its bucket counter, to its egress queue depth and
to the buffer total T.
A shared charge also adds n to its pool's U, and a global headroom charge adds
n to both the PG's G and the pool's GU.

The PG's service pool is the pool its shared cells were charged to.
After reset it is the pool of the PG's active threshold set.
A PG follows a new pool of its active set at the end of a clock *c* in which
its committed shared count S in C(c) is zero and no admission request for the
PG was presented at clocks *c - 3* to *c*.
Every shared cell therefore leaves the pool it entered.

The response carries ``admit``, the bucket and the reason.
A dropped request on a PG that is lossless in the set that the request uses,
with reason 3 or 5, latches the lossless-drop interrupt cause.

Release
-------

A release presented at *t* is answered on the same lane at *t + 6*.
A release of n cells drains its PG in the reverse order of the charge, each
part as far as its count in the view allows:

1. the PG's global headroom share G, which also leaves GU,
2. the PG's headroom H,
3. the PG's shared count S, which also leaves U of the PG's service pool,
4. the PG's minimum M.

The release subtracts min(n, Q) from its egress queue depth Q, and the cells
drained from the PG from the buffer total.
A release that names another queue than its packet's is clamped and flagged
by the same rule.
Nothing protects a queue depth that releases naming other queues let grow
past 65,535, and it wraps.
When the PG yields less than n cells, or the queue holds less than n, the
counters clamp at zero and the response has ``rel_rsp_uflow`` set.
A release with a length of 0 or above 63 changes nothing and also has
``rel_rsp_uflow`` set.
Either case latches the release-underflow interrupt cause.
Releases are processed on every port, enabled or not, and whether or not they
are discards.

Counters and watermarks
-----------------------

Conservation holds in C(c) at every clock: the buffer total equals the sum of
every PG's M, S, H and G, equals the sum of every queue depth when no release
has underflowed, and equals the sum of the pool counts U, the global headroom
use GU and every PG's M and H.

Watermarks keep the peak of a counter in the committed state.
A watermark *w* of value V follows w(c+1) = max(w(c), V(c)).
A PG's headroom watermark follows H + G.
The watermarks are the PG headroom (128), the queue depth (128), the pool use
(4), the global headroom use and the buffer total.

Writing WM_CLEAR restarts the selected watermarks.
For a write that completes at clock *w*, each selected watermark takes
w(w+2) = V(w+1) and follows the rule above from there.
Kinds 3, 4 and 7 ignore the index.
A write whose kind is 5 or 6, whose index is not below the number of PGs,
queues or pools of its kind, or whose byte 0 is not written restarts no
watermark.

PFC transmit
------------

Every lossless PG has a state, XON or XOFF, which is XON after reset.
A lossy PG is always XON and never appears in a request.

The PG's level is L = S + H + G in the committed state.
An admission *event* is raised for an admitted packet of a lossless PG that
is charged to PG headroom or global headroom, or is charged to shared with
S + H + G + n >= XoffThreshold in its view.
An admission presented at *t* raises its event at clock *t + 3*.

The state at clock *c + 1* follows from clock *c*:

* a PG that is not lossless at *c* is XON;
* a PG with an event at *c*, or with L >= XoffThreshold at *c*, is XOFF;
* an XOFF PG with L <= XonThreshold and H + G = 0 at *c* becomes XON;
* otherwise the state is kept.

A port is *enabled* when its PORT_ENABLE bit is set and the port mode has it
(every port in 16 x 50G, the even ports in 8 x 100G, ports 0 and 8 in
2 x 400G; the mask is cut to ``NUM_PORTS``).
A reduced size keeps these port numbers, so with fewer than 9 ports the
2 x 400G mode has port 0 alone, and with 2 ports the 8 x 100G mode does too.
Each mode keeps its speed and its quanta-per-clock register.

Each PG also keeps two flags.
*Send-XOFF* says that the PG's XOFF must reach the MAC without waiting for
the gap.
*XON-owed* says that an XON for the PG is still to be sent.

* Send-XOFF at *c + 1* is set when the PG is XOFF at *c + 1* and it was XON
  at *c*, or its port was not enabled at *c*, or send-XOFF was set at *c* and
  the frame taken at *c* did not carry the PG as XOFF.
* XON-owed at *c + 1* is set when the PG is lossless at *c*, XON at *c + 1*,
  and either XOFF at *c* or XON-owed at *c* with no frame taken at *c* that
  carried the PG as XON.

A PG whose port is disabled keeps send-XOFF while it is XOFF, so its XOFF is
sent as soon as the port is enabled again.
An owed XON is kept while the port is disabled and is offered again once it
is enabled.

Each port keeps a gap counter and a refresh counter, both zero after reset.
At a clock *c* with a frame taken, the gap counter loads the MinGap of clock
*c* and, when the frame carried an XOFF, the refresh counter loads the
PauseTime of clock *c* divided by two, rounded down.
At other clocks the gap counter counts down by one.
In every clock in which it does not load, the refresh counter counts down by
the port's quanta of the clock.
Both stop at zero.

The request of a port at clock *c + 1* is computed from the PG states,
levels, thresholds and commits of clock *c*, and from the flags, gap counter
and refresh counter of clock *c + 1*, which already account for the frame
taken at *c*:

* PG *i* is *offered as XOFF* when it is lossless and XOFF at *c*.
* PG *i* is *offered as XON* when it is lossless and XON at *c*, XON-owed at
  *c + 1*, has L <= XonThreshold at *c*, and no admission of the PG commits
  at *c* (an admission presented at *c - 3* that was charged to shared,
  headroom or global headroom).
* The request is *urgent* when a PG offered as XOFF has send-XOFF at
  *c + 1*.
* The request is *due* when the gap counter is zero at *c + 1* and either a
  PG is offered as XON, or a PG is offered as XOFF and the refresh counter is
  zero at *c + 1*.
* ``pfc_req_valid`` is high when the port is enabled at *c* and the request
  is urgent or due, so a valid request always has a nonzero vector.
* While valid, bit *i* of ``pfc_req_cev`` is set for every PG offered as XOFF
  or XON, its time is PauseTime for XOFF and zero for XON, and the other
  classes carry zero.
  While not valid, the vector and the times are zero.

The MAC takes a frame at a clock in which ``pfc_req_valid`` and
``pfc_req_ready`` are both high, and the frame carries the vector and times
of that clock.
The MAC may hold ``pfc_req_ready`` low for any time.
``pfc_req_valid`` may fall without a frame being taken when nothing is left
to send, and the contents of a pending request follow the state every clock,
so a newer state merges into it.

A newly XOFF PG, or a PG in XOFF on a port that becomes enabled, is never
held by the gap.
An admission presented at *t* that raises an event sets the PG's XOFF at
*t + 4*, and the request carrying it is valid at *t + 5*, unless the PG is
back in XON at *t + 5*.
After a frame taken at *c*, a refresh or XON request can be valid again at
*c + MinGap + 1* at the earliest.
The latency budget is 6 clocks, from the admission presented at *t* to the
first clock with ``pfc_req_valid`` high and the PG's bit set with a nonzero
time.
An XON bit at clock *c + 1* implies that the PG's level in C(c + 1) is at or
below the XonThreshold of clock *c*.

PauseTime must be 2 or more.
MinGap must not exceed the clocks that PauseTime / 2 quanta take at the speed
of the port mode (49 clocks for a PauseTime of 20 at 50G), because a refresh
waits for the gap, and a longer gap lets the partner's pause run out while
the PG is still XOFF.
A PG that a commit makes lossy while in XOFF leaves XOFF without an owed XON,
so its partner's pause runs out by the partner's timer.

Quantum tick
------------

PFC times are in quanta of 512 bit times, so a quantum lasts a different
number of clocks at each port speed.
The port mode sets one speed for every port, and one phase accumulator with
24 fraction bits serves them all.
In every clock *c* it adds Q(c), the quanta per clock of the port mode at *c*
(QPC_50G in 16 x 50G and in mode 3, QPC_100G in 8 x 100G, QPC_400G in
2 x 400G).
The integer part of the sum is the *yield* y(c), 0 to 3 quanta, which the
refresh counters and the pause timers use at *c*, and the fraction is the
*phase* φ(c + 1).
The phase is zero after reset and starts adding in the first clock with
``ready`` high.
The yield is held at 3, so QPC values of 3.0 quanta (0x3000000) or more are
not supported.
The reset values 0x341556, 0x682AAB and 0x1A0AAAB are 625/3072, 1250/3072
and 5000/3072 quanta per clock at 480 MHz, scaled by 2^24 and rounded up.

PFC receive
-----------

The MACs hand up the MAC Control frames they receive on one AXI4-Stream.
``rx_tready`` equals ``ready``, so a beat is taken in every clock in which
``rx_tvalid`` and ``ready`` are high.
A frame is the sequence of beats up to and including the beat with
``rx_tlast``, and frames follow each other with no gap and are never
interleaved.
The first beat taken after ``ready`` rises starts a frame.

The port takes packed frames only.
In every frame the bytes with ``rx_tkeep`` set come first, so null bytes may
only follow its last data byte, and beats with no byte set may end it.
A frame with a null byte before a data byte is not supported.
Byte *i* of a frame is ``rx_tdata[8*(i mod 8) +: 8]`` of its beat *i* / 8,
whatever ``rx_tkeep`` says.
The frame's length L is the number of ``rx_tkeep`` bits set over all its
beats, and the MAC has removed the FCS, so a MAC Control frame has L = 60.
The receiving port is ``rx_tuser[PORT_W-1:0]`` of the first beat, and the
frame is bad when the top bit of ``rx_tuser`` is set on any of its beats.

The checks below run in order on a frame whose last beat is taken at clock
*f*, and the first that applies rejects it with its reason:

1. the frame is bad;
2. L is not 60;
3. bytes 0 to 5 are not 01-80-C2-00-00-01;
4. bytes 12 and 13 are not 0x88 and 0x08;
5. the opcode, bytes 14 (high) and 15, is neither 0x0101 nor 0x0001;
6. the port is not enabled at *f*, or its receive mode at *f* does not take
   the opcode (PFC mode takes 0x0101, PAUSE mode takes 0x0001, modes 0 and 3
   take neither).

A frame that passes every check is *accepted*.
The frame *acts* at clock *a* = *f* + 1, whether accepted or rejected, and a
rejected frame changes no timer.
An accepted PFC frame carries the class-enable vector in byte 17 (bit *i* for
priority *i*, byte 16 is ignored) and the time of priority *i* in bytes
18 + 2i (high) and 19 + 2i.
It loads the timer of every priority whose enable bit is set with that
priority's time, and leaves the other timers alone, so a nonzero time on a
disabled class is ignored.
An accepted PAUSE frame carries one time in bytes 16 (high) and 17 and loads
it into all the timers of its port.
Bits and times of priorities at or above ``NUM_PRIOS`` are ignored.

Each egress queue has a pause timer with a run flag, a signed remaining count
in quanta and a load phase p0.
A load of time T at clock *a* sets, at *a* + 1, the run flag when T is not
zero (a time of zero releases the pause at once), the count to T - y(a), and
p0 to φ(a).
In every other clock *c* a running timer *expires* when its count is below
zero, or is zero with φ(c) >= p0.
An expiring timer clears its run flag at *c* + 1, and a running timer that
does not expire subtracts y(c) from its count.
A load wins over an expiry in the same clock.
The queue is *paused* at *c* when its timer runs and does not expire at *c*.
Timers run on every port, enabled or not, and keep running through changes
of the receive mode.

The rule makes the pause exact to the quantum: with Q constant, a time T
loaded at *a* expires at the first clock *c* with (c - a) x Q >= T.
A frame whose last beat is taken at *f* therefore pauses its classes in
``egr_eligible`` from *f* + 3, and the first clock at which such a class can
be eligible again is *f* + 2 + ceil(T / Q).
With the reset QPC values this is within one clock of the ideal
*f* + 2 + T x 3072/625 at 50G, T x 3072/1250 at 100G and T x 3072/5000 at
400G, for every arrival phase and every T up to 65,535.

Every frame counts in the statistics of its port, and a rejected frame latches
the rejected-frame interrupt cause.

Egress credits and eligibility
------------------------------

Each egress port's MAC has a TX FIFO, whose space is split into a reserved
credit R for each traffic class and a shared credit S\ :sub:`p` for the
port, both in cells.
Each queue *q* keeps its reserved use U\ :sub:`r` (0 to R) and its borrow B
from the shared credit, and each port keeps its shared use U\ :sub:`s`.
All are zero after reset.

A *consumption* is a release presented at *c* with a length of 1 to 63 cells
that is not a discard, on its egress queue (``rel_req_eg_port``,
``rel_req_tc``), and is applied in the update of clock *c* + 1.
A *return* is a credit-return lane presented at *c*, on its port and traffic
class, and is applied in the update of clock *c* + 2.
A return therefore lands one update after a consumption presented in the same
clock, so a MAC may return cells in the clock it takes them.
In the update of clock *c*, every queue *q* of a port that is enabled at *c*
takes RET, the sum of the returns presented at *c* - 2, and CON, the sum of
the consumptions presented at *c* - 1, and:

1. repays its own borrow first, x = min(RET, B), then its reserved use,
   y = min(RET - x, U\ :sub:`r`), and RET - x - y > 0 is a return underflow;
2. consumes from the reserved credit first, r = min(CON, max(0, R - U'\ :sub:`r`)),
   where U'\ :sub:`r` = U\ :sub:`r` - y, and wants to borrow w = CON - r;
3. sets U\ :sub:`r` to U'\ :sub:`r` + r and B to min(S\ :sub:`p`, B - x + w).

The port sets U\ :sub:`s` to min(S\ :sub:`p`, max(0, U\ :sub:`s` - X) + W),
where X and W are the sums of x and w over its queues, and
max(0, U\ :sub:`s` - X) + W > S\ :sub:`p` is a credit overrun.
A return underflow or a credit overrun in the update of clock *c* is a credit
error event at *c* + 1.
Lanes on one queue in one clock add up, so their order does not matter.
While a port is disabled its U\ :sub:`r`, B and U\ :sub:`s` are held at zero,
and the consumptions and returns that an update of a disabled port would apply
are ignored with no error.
Releases and returns presented while ``ready`` is low are not taken, and none
of them is applied after ``ready`` rises.
The MAC's TX FIFO of a port must be empty, with no return outstanding, before
the port is enabled again, and R and S\ :sub:`p` should change only while the
port is disabled.

The outputs at *c* + 1 follow from clock *c* and from the credits after the
update of clock *c*:

* ``egr_eligible`` of queue *q* on port *p* is high when *p* is enabled at *c*,
  *q* is not paused at *c* or is recovering (see PFC watchdog), and either
  R - U\ :sub:`r` >= RsvThreshold or S\ :sub:`p` - U\ :sub:`s` >= ShrThreshold;
* ``egr_flush`` of *q* is high when its depth in C(c) is not zero and either
  *p* is not enabled at *c*, or *q* is recovering at *c* in drop mode.

The credit terms of ``egr_eligible`` at *c* + 1 thus account for every
release presented up to *c* - 1 and every return presented up to *c* - 2,
while the port-enable, pause and recovery terms, and ``egr_flush``, follow
clock *c* itself.
Because U\ :sub:`r` and U\ :sub:`s` are never negative, the reserved term can
take effect only when R >= RsvThreshold, and the shared term only when
S\ :sub:`p` >= ShrThreshold.
A threshold above its credit leaves that term off for good, so firmware must
keep R >= RsvThreshold for every class that is to send on its reserved credit
alone.
Both outputs are low while ``ready`` is low and in the first clock with
``ready`` high.
A queue whose port is disabled, by PORT_ENABLE or by the port mode, is
therefore never eligible and is flushed until it is empty.
Releases are processed on every port, so the flushed cells leave by discard
releases and their PGs drain.

The scheduler's part of the contract is this:

* a release that is not a discard is issued for queue *q* at clock *c* only
  when ``egr_eligible`` of *q* is high at *c*, and
* while ``egr_flush`` of *q* is high, its packets leave as discard releases,
  which consume no credit.

The vector at *c* accounts for every release presented up to *c* - 2, so the
releases of *c* - 1 and *c*, at most six of 63 cells, are not yet in it.
With RsvThreshold and ShrThreshold at least 378 cells (their reset value), a
scheduler that keeps the contract never overruns a credit, whether it sends
on one queue's reserved credit or spreads its releases over the queues of a
port on the shared credit.
The reset value of R, 384 cells, is above the reset RsvThreshold, so every
class of a port can send on its reserved credit while another class of the
port, paused by the link partner, holds the whole shared credit.

PFC watchdog
------------

The watchdog recovers a traffic class that the link partner keeps paused
while its queue holds cells.
It counts on a coarse tick.
A tick counter k, zero after reset, gives a tick at every clock with k = 0
and ``ready`` high, and then loads max(WD_TICK, 1) - 1.
At other clocks with ``ready`` high it counts down by one, and while
``ready`` is low it holds.

Each queue *q* of port *p* has a watch count *n* and a recovery count *m*,
both zero after reset.
The queue is *stalled* at *c* when *p* is enabled, the watchdog is enabled,
*q* is paused at *c* and its depth in C(c) is not zero.
The queue is *recovering* at *c* when *m* > 0.
From clock *c* to *c* + 1:

* when *p* is not enabled or the watchdog is disabled, *n* and *m* become
  zero;
* otherwise, when *q* is recovering, *n* becomes zero and *m* counts down by
  one at a tick;
* otherwise, when *q* is not stalled, *n* becomes zero;
* otherwise, at a tick, *n* + 1 >= WD_LIMIT is a *storm* at *c*: *n* becomes
  zero and *m* loads WD_RESTORE, and below the limit *n* counts up by one.

A recovering queue ignores its pause in ``egr_eligible``, and in drop mode it
is also flushed while its queue holds cells.
Its timer keeps running and still takes frames, so a queue that is still
paused when recovery ends is watched again from zero.
A WD_RESTORE of zero reports storms with no recovery.
A storm at *c* is a watchdog storm event at *c* + 1, which counts in the
storm statistic of its port and latches the watchdog interrupt cause.
The ingress PGs of the flushed cells keep their charge until the discard
releases arrive.

Registers
---------

The APB4 slave has 16 address bits and 32-bit registers.
Every transfer has exactly one wait state: ``pready`` is low in the first
access clock and high in the second, with ``prdata`` and ``pslverr``.
``pready`` is low outside a transfer.
A write takes effect at the end of the clock in which ``pready`` is high.
A read returns the value of the first access clock.
Fields narrower than 32 bits read zero in the unused bits, which ignore
writes.
``pstrb`` selects the bytes written.
In COMMIT, INT_STATUS and STAT_CLEAR, and in the index byte of WM_CLEAR, a
byte that is not written counts as zero.

A transfer ends with ``pslverr`` set and changes nothing when its address is
not in the map, or when it writes a read-only register.
A read of a write-only register returns zero without an error, and a read
that ends with ``pslverr`` returns zero.
The map has room for at most 16 ports and 8 priorities, and PORT_ENABLE,
COMMIT, RX_MODE and WM_CLEAR use only the bits of the configured ports and
indices.
At a reduced size the threshold banks and every per-port and per-priority
bit keep their full-size positions, and the bits of ports at or above
``NUM_PORTS`` and of priorities at or above ``NUM_PRIOS`` read zero and
ignore writes (in PORT_ENABLE, RX_MODE, PFC_STATE and PAUSE_STATE, for
example).
The tables indexed by PG or queue (counters, watermarks, CRD_USED and the
statistics) take the index of the configured size, so at 2 x 2 PG 3 is at
0x8060.

Per-port shadow banks
~~~~~~~~~~~~~~~~~~~~~

The PG thresholds are held twice.
Firmware writes the *shadow* bank of a port.
A write of a port mask to COMMIT copies the shadow bank of every port in the
mask into the *active* bank at the end of the clock in which the write
completes, so all of them change at one edge.
An admission presented at the clock after that edge is the first to use the
new set, and every earlier one uses the old set for every test.
PFC transmit uses the new set from the same clock.

Firmware must not commit a set in which the limits of one PG rise before the
cells charged under the old limits of another have drained.
The buffer total test (reason 3) keeps the cells charged within the buffer
whatever the sets.

.. list-table:: Global registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x534C4201
     - block identifier
   * - 0x0008
     - PORT_MODE
     - RW
     - 0
     - [1:0] 0 = 16 x 50G, 1 = 8 x 100G, 2 = 2 x 400G, 3 = no port
   * - 0x000C
     - PORT_ENABLE
     - RW
     - all ones
     - one bit per port
   * - 0x0010
     - COMMIT
     - WO
     - 0
     - one bit per port, copies those shadow banks to the active banks
   * - 0x0014
     - GHDRM_SIZE
     - RW
     - 4096
     - [15:0] GlobalHeadroomSize in cells
   * - 0x0018
     - PAUSE_TIME
     - RW
     - 0xFFFF
     - [15:0] XOFF time in quanta
   * - 0x001C
     - MIN_GAP
     - RW
     - 64
     - [15:0] clocks between frames for refresh and XON
   * - 0x0020 + 4k
     - POOL_SIZE k
     - RW
     - 20480, 0, 0, 0
     - [15:0] PoolSize of service pool k, k = 0 to 3
   * - 0x0030
     - QPC_50G
     - RW
     - 0x341556
     - [25:0] quanta per clock, 24 fraction bits
   * - 0x0034
     - QPC_100G
     - RW
     - 0x682AAB
     - [25:0]
   * - 0x0038
     - QPC_400G
     - RW
     - 0x1A0AAAB
     - [25:0]
   * - 0x0040
     - INT_STATUS
     - W1C
     - 0
     - [0] lossless drop, [1] release underflow, [2] credit error,
       [3] watchdog storm, [4] rejected frame
   * - 0x0044
     - INT_ENABLE
     - RW
     - 0
     - same bits, ``irq`` is high while any enabled cause is latched
   * - 0x0048
     - WM_CLEAR
     - WO
     - 0
     - [2:0] kind (0 PG headroom, 1 queue, 2 pool, 3 global headroom,
       4 total, 7 all), [15:8] index within the kind
   * - 0x004C
     - STAT_CLEAR
     - WO
     - 0
     - [0] clears every statistic
   * - 0x0050
     - RX_MODE
     - RW
     - 0xAAAAAAAA
     - [2p+1:2p] receive mode of port p
   * - 0x0054
     - CRD_RSV_SIZE
     - RW
     - 384
     - [11:0] reserved credit R of every queue, in cells
   * - 0x0058
     - ELIG_RSV_THR
     - RW
     - 378
     - [11:0] RsvThreshold in cells
   * - 0x005C
     - ELIG_SHR_THR
     - RW
     - 378
     - [11:0] ShrThreshold in cells
   * - 0x0060
     - WD_CFG
     - RW
     - 0
     - [0] watchdog enable, [1] drop mode
   * - 0x0064
     - WD_TICK
     - RW
     - 480
     - [15:0] clocks per watchdog tick
   * - 0x0068
     - WD_LIMIT
     - RW
     - 200
     - [15:0] ticks stalled before a storm
   * - 0x006C
     - WD_RESTORE
     - RW
     - 200
     - [15:0] ticks of recovery
   * - 0x0080 + 4p
     - PFC_STATE p
     - RO
     - 0
     - [7:0] XOFF state, [15:8] XON-owed, of the PGs of port p
   * - 0x00C0 + 4p
     - CRD_SHR_SIZE p
     - RW
     - 1024
     - [11:0] shared credit S\ :sub:`p` of port p, in cells
   * - 0x0100 + 4p
     - PAUSE_STATE p
     - RO
     - 0
     - [7:0] paused, [15:8] recovering, of the queues of port p
   * - 0x0140 + 4p
     - CRD_SHR_USED p
     - RO
     - 0
     - [11:0] U\ :sub:`s` of port p
   * - 0x0200 + 4q
     - CRD_USED q
     - RO
     - 0
     - [11:0] U\ :sub:`r`, [27:16] B, of queue q

A status register read returns the state of the first access clock.

Interrupts
~~~~~~~~~~

Each cause of INT_STATUS is latched at the end of the clock of its event, so
it reads as set from the next clock, and ``irq`` is high in every clock in
which a latched cause is enabled in INT_ENABLE.
An INT_STATUS write of one at clock *w* clears a cause unless an event at *w*
raises it again.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - event clock
   * - 0
     - lossless drop
     - the response of a lossless PG's drop with reason 3 or 5
   * - 1
     - release underflow
     - a release response with ``rel_rsp_uflow``
   * - 2
     - credit error
     - *c* + 1 for a return underflow or overrun in the update of *c*
   * - 3
     - watchdog storm
     - *c* + 1 for a storm at *c*
   * - 4
     - rejected frame
     - the clock at which a rejected frame acts, *f* + 1

Statistics
~~~~~~~~~~

Statistics are 32-bit counters of events, which wrap from 0xFFFFFFFF to zero.
An event at clock *e* counts from clock *e* + 2, so a read whose first access
clock is *c* returns the events at clocks up to *c* - 2.
Several events of one clock on one counter all count.
A statistic is read and write: a write at clock *w* loads the bytes that
``pstrb`` selects, keeps the others as a read with first access clock *w*
would return them, and the statistic then adds the events at clocks from
*w* - 1 on.
A write of one to STAT_CLEAR at *w* clears every statistic in the same way.
A frame counts at the clock at which it acts.

.. list-table:: Statistics, read and write
   :header-rows: 1

   * - address
     - name
     - counts
   * - 0xA000 + 4 x pg
     - DROP_PG
     - admission responses with ``adm_rsp_admit`` low, on the request's PG
   * - 0xA200 + 4 x q
     - ECN_MARK
     - release responses with ``rel_rsp_ce`` high, on the release's queue
   * - 0xA400 + 4p
     - PFC_TX
     - frames taken by the MAC of port p
   * - 0xA440 + 4p
     - PFC_RX
     - accepted PFC frames received on port p
   * - 0xA480 + 4p
     - PAUSE_RX
     - accepted PAUSE frames received on port p
   * - 0xA4C0 + 4p
     - RX_REJECT
     - rejected frames received on port p
   * - 0xA500 + 4p
     - WD_STORM
     - storms of the queues of port p
   * - 0xA540 + 4r
     - DROP_REASON r
     - admission drops with reason r, r = 1 to 5
   * - 0xA560 + 4r
     - REJECT_REASON r
     - rejected frames with reason r, r = 1 to 6

DROP_REASON 0 and REJECT_REASON 0 are not mapped.

.. list-table:: Per-PG thresholds, port p, priority i
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x00
     - MIN_LIMIT
     - 32
     - [15:0] MinLimit
   * - 0x04
     - HDRM_LIMIT
     - 32
     - [15:0] HeadroomLimit
   * - 0x08
     - XOFF_THR
     - 512
     - [15:0] XoffThreshold
   * - 0x0C
     - XON_THR
     - 256
     - [15:0] XonThreshold
   * - 0x10
     - PG_CFG
     - 0x007
     - [3:0] alpha code, [5:4] service pool, [8] lossless

The shadow bank of port p and priority i is at
``0x1000 + p x 0x200 + i x 0x20 + offset``, read and write.
The active bank is at ``0x3000 + p x 0x200 + i x 0x20 + offset``, read only.
The ECN parameters of the port's queues take offsets 0x100 to 0x17F of the
same 0x200 bytes (see ECN marking).
Offsets 0x14 to 0x1C of each priority and 0x180 to 0x1FF of each port are not
mapped.

.. list-table:: Counters and watermarks, read only
   :header-rows: 1

   * - address
     - name
     - fields
   * - 0x8000 + pg x 0x20
     - PG_MIN
     - [15:0] M
   * - + 0x04
     - PG_SHARED
     - [15:0] S
   * - + 0x08
     - PG_HDRM
     - [15:0] H
   * - + 0x0C
     - PG_GHDRM
     - [15:0] G
   * - + 0x10
     - PG_POOL
     - [1:0] service pool followed
   * - + 0x14
     - PG_HDRM_WM
     - [15:0] peak of H + G
   * - 0x9000 + q x 8
     - Q_DEPTH
     - [15:0] egress queue depth
   * - + 0x04
     - Q_DEPTH_WM
     - [15:0] peak depth
   * - 0x9400 + k x 8
     - POOL_USED
     - [15:0] U of pool k
   * - + 0x04
     - POOL_USED_WM
     - [15:0] peak U
   * - 0x9420
     - GHDRM_USED
     - [15:0] GU
   * - 0x9424
     - GHDRM_USED_WM
     - [15:0] peak GU
   * - 0x9428
     - TOTAL
     - [15:0] buffer total
   * - 0x942C
     - TOTAL_WM
     - [15:0] peak total

Addresses of PGs, queues and ports beyond the configured size are not mapped,
here and in every other table.

ECN marking
-----------

Every release is marked or not at dequeue.
The depth *d* of a release is the depth of its egress queue in its view,
before its own cells leave, so it includes the departing packet.
Each queue has four parameters in its port's threshold banks, committed
with the PG thresholds: Kmin, Kmax, Pmax and Slope.
The marking probability, in units of 2^-16, is

* zero for d < Kmin,
* min(Pmax, ((d - Kmin) x Slope) >> 8) for Kmin <= d < Kmax,
* one (always marked) for d >= Kmax.

Slope is the probability added per cell in units of 2^-24.
The product is exact, 16 by 16 bits, and the shift drops its low 8 bits.

Each release lane *k* has a 32-bit LFSR.
It holds its seed after reset and in the first clock with ``ready`` high,
and in every later clock it advances by 16 steps.
One step shifts the register right by one bit and, when the bit shifted out
is one, XORs it with 0x80200003 (the polynomial x^32 + x^22 + x^2 + x + 1).
The seeds are 0xACE12461, 0x13579BDF and 0x2468ACE0 for lanes 0, 1 and 2.
A release presented at clock *t* on lane *k* draws *r*, bits 15:0 of the
lane's LFSR at *t*.
It is marked CE when it is ECT, is not a discard, and either
d >= Kmax or r is below the probability.
The test d >= Kmax comes first, so with Kmax below Kmin every depth at or
above Kmax is marked.
A release with a bad length is not marked.
The mark is ``rel_rsp_ce`` on the release response at *t + 6*.

.. list-table:: Per-queue ECN parameters, port p, traffic class i
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x100 + i x 0x10
     - ECN_KMIN
     - 0xFFFF
     - [15:0] Kmin in cells
   * - + 0x04
     - ECN_KMAX
     - 0xFFFF
     - [15:0] Kmax in cells
   * - + 0x08
     - ECN_PMAX
     - 0
     - [15:0] Pmax in units of 2^-16
   * - + 0x0C
     - ECN_SLOPE
     - 0
     - [15:0] Slope in units of 2^-24 per cell

The parameters are at these offsets from the port's shadow bank base
(0x1000 + p x 0x200) and, read only, from its active bank base
(0x3000 + p x 0x200).
A commit copies them with the PG thresholds, and a release presented at the
clock after the commit edge is the first to use them.
With the reset values no packet is marked below a depth of 65,535.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - on
     - outcome
   * - admission lanes of one clock
     - one PG, pool, global headroom or total
     - lane order, each sees the charges of the lanes below it
   * - release lanes of one clock
     - one PG, pool or queue
     - lane order, each drains from what the lanes below it left
   * - an admission and a release of one clock
     - one PG, pool or queue
     - neither sees the other, both apply
   * - a commit and admissions
     - one PG
     - admissions presented up to the completing clock use the old set,
       later ones the new set
   * - a commit changing the service pool
     - a PG holding shared cells
     - the PG follows the new pool by the rule under Admission
   * - an event and the XON condition
     - one PG
     - XOFF wins
   * - a frame taken and a PG newly XOFF
     - one port
     - the new XOFF stays pending and is sent in the next frame, with no gap
   * - a watermark clear and a new peak
     - one watermark
     - the clear restarts from the current value, which includes the peak
   * - a port disabled with a request pending
     - one port
     - the request falls, XOFF PGs keep send-XOFF
   * - a frame's load and an expiry
     - one pause timer
     - the load wins, and a time of zero releases the pause at *a* + 1
   * - a return and a consumption presented in one clock
     - one queue or port
     - the consumption is applied one update before the return
   * - the returns and consumptions of one update
     - one queue or port
     - the lanes add up, returns are applied first, then consumptions
   * - recovery and a new frame
     - one queue
     - the timer loads, and the pause is ignored until recovery ends
   * - a port disabled with cells queued
     - one egress port
     - not eligible, flushed until each queue is empty, credits held at zero
   * - a statistic write or clear and an event
     - one statistic
     - events from the clock before the write on count
   * - an INT_STATUS clear and an event
     - one cause
     - the event wins
   * - APB accesses
     - one register
     - one transfer at a time, in order

Egress scheduler
----------------

The egress scheduler (``slb_sch_top``) is a block of its own, with its own
file list (``rtl/slb_sch_top.f``) and register header
(``sw/slb_sch_regs.h``).
For one pipe of ``NUM_PORTS`` ports and ``NUM_PRIOS`` traffic classes it
decides which egress queue sends its head packet next, with the queue
numbering of the engine (``queue = port * NUM_PRIOS + tc``).
The queue manager of the packet buffer tells it of every packet appended to
a queue, takes its grants, dequeues the head packet of each granted queue and
reports the packet's length back.
In the switch the eligibility and flush vectors come from the engine's
``egr_eligible`` and ``egr_flush`` outputs, and the block can be used without
the engine.

Inside a port, strict-priority classes are served first, highest traffic
class first, and then the weighted classes by deficit weighted round robin
(DWRR).
Every queue and every port has a token-bucket shaper.
Across the ports, three grant lanes are shared round robin.
The scheduler knows packets only by count, so a grant names a queue and the
queue manager sends that queue's head packet.

The parameters, widths and register offsets below are those of
``rtl/slb_sch_defs.vh``.
The block takes ``NUM_PORTS`` from 2 to 16 and ``NUM_PRIOS`` from 2 to 8.

Clock and reset
~~~~~~~~~~~~~~~

The scheduler has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``, with the clock conventions and the ``ready`` timing of the engine:
``ready`` is low while ``rst_n`` is asserted and for the two clocks after the
clock in which its release is sampled, and high from the third.

While ``ready`` is low, enqueue and report lanes are not taken, no grant is
issued and ``pready`` is held low, so an APB transfer waits, as in the
engine.
Reset clears every count, candidate, pointer, deficit, statistic, interrupt
cause and register, sets every bucket to its full reset burst, and clears
the sampled eligibility and flush bits.
Packets that the queue manager still holds after a reset are unknown to the
scheduler and are never granted, and reports for grants issued before the
reset are unexpected reports (see Reports).
The queue manager must therefore be reset with the scheduler.

Top-level ports
~~~~~~~~~~~~~~~

Lane and vector fields are packed as in the engine.
The three lanes of each kind are independent, and several lanes of one clock
may name the same queue.

.. list-table:: Scheduler ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``enq_valid``
     - in
     - 3
     - one packet appended to the queue on the lane
   * - ``enq_queue``
     - in
     - 3 x QUEUE_W
     - queue of the packet
   * - ``egr_eligible``
     - in
     - NUM_QUEUES
     - the queue may be granted normally
   * - ``egr_flush``
     - in
     - NUM_QUEUES
     - the queue's packets must be discarded
   * - ``gnt_valid``
     - out
     - 3
     - grant on the lane, registered
   * - ``gnt_queue``
     - out
     - 3 x QUEUE_W
     - queue whose head packet is to be dequeued
   * - ``gnt_discard``
     - out
     - 3
     - the packet is to be discarded, not sent
   * - ``rpt_valid``
     - in
     - 3
     - report on the lane, for one grant
   * - ``rpt_queue``
     - in
     - 3 x QUEUE_W
     - queue of the granted packet
   * - ``rpt_bytes``
     - in
     - 3 x 14
     - length of the packet in bytes, 1 to 16,383
   * - ``rpt_discard``
     - in
     - 3
     - the grant was a discard grant
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``, ``pready``, ``prdata``, ``pslverr``
     - 
     - 
     - APB4 slave with the widths of the engine; ``pprot`` is ignored
   * - ``ready``
     - out
     - 1
     - high when lanes and APB transfers are taken
   * - ``irq``
     - out
     - 1
     - an enabled interrupt cause is latched

Grant lanes are filled from lane 0 upward, and a lane with ``gnt_valid`` low
drives zero on ``gnt_queue`` and ``gnt_discard``.
A lane whose queue index is not below ``NUM_QUEUES`` is ignored, with no
error, on the enqueue and report lanes alike.

Queue state
~~~~~~~~~~~

Each queue *q* holds a count N\ :sub:`q` of packets that are neither in a
candidate nor granted (16 bits), an outstanding count O\ :sub:`q` of grants
not yet answered by a report (7 bits), a deficit D\ :sub:`q` in bytes
(24 bits, two's complement) and a queue bucket T\ :sub:`q`.
Each port *p* holds a port bucket P\ :sub:`p`, one *candidate* (valid bit
v\ :sub:`p`, traffic class t\ :sub:`p` and one or two packets
n\ :sub:`p`), a flush pointer F\ :sub:`p` and a DWRR pointer W\ :sub:`p`.
The block holds one grant pointer A over the ports.
All are zero after reset, except the buckets.

The bits e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c) used at clock *c* are
``egr_eligible`` and ``egr_flush`` of *q* presented at *c* - 1.
Every rule below reads the state at *c* and gives the state at *c* + 1, so
nothing of clock *c* (an enqueue, an issue, a round) is seen by another rule
of the same clock unless the rule says so.
Everything that the rules read from a register (Q_CFG, quantum, estimate,
rate, burst, overhead) is its value at *c*.

A queue *q* of port *p* is *ready* at *c* when N\ :sub:`q` > 0,
O\ :sub:`q` < OUT_LIMIT (64), e\ :sub:`q`\ (c) = 1, f\ :sub:`q`\ (c) = 0,
its queue shaper conforms and the shaper of *p* conforms.
It is *flushable* at *c* when f\ :sub:`q`\ (c) = 1, N\ :sub:`q` > 0 and
O\ :sub:`q` < OUT_LIMIT.
A DWRR queue (Q_CFG bit 0 set) is *in credit* when D\ :sub:`q` > 0, and
every other queue is a strict-priority queue.

Enqueues
~~~~~~~~

An enqueue lane presented at *c* with ``ready`` high adds one to the count
of its queue at *c* + 1.
Lanes on one queue add up.
The count at *c* + 1 is the count at *c* with the enqueues, the packets that
a cancel returns and the packets that a pick takes (see below), summed
exactly.
When that sum would pass 65,535, the count is 65,535 instead, the packets
beyond it are lost, and the clock is an enqueue-overflow event, also when the
packets returned by a cancel take it past the limit.

Picking a candidate
~~~~~~~~~~~~~~~~~~~

A port is *free* at *c* when it has no candidate, or when its candidate is
issued in full or cancelled at *c* (see Issue).
A free port picks at *c* in this order:

1. When some queue of the port is flushable, the first flushable class at or
   after F\ :sub:`p`, in the order F\ :sub:`p`, F\ :sub:`p` + 1, and so on,
   wrapping at ``NUM_PRIOS``.
   F\ :sub:`p` becomes that class plus one, wrapping.
2. Otherwise, when some strict-priority queue is ready, the ready
   strict-priority queue of the highest class.
3. Otherwise, when some DWRR queue is ready and in credit, the first such
   class at or after W\ :sub:`p`, wrapping.
4. Otherwise, when some DWRR queue is ready, the port runs a *round*: every
   ready DWRR queue of the port adds its quantum to its deficit.
   The port then picks the first ready DWRR class at or after
   W\ :sub:`p` whose D\ :sub:`q` + quantum is above zero, or nothing when
   there is none.
5. Otherwise nothing.

After a DWRR pick of class *i* (steps 3 and 4), W\ :sub:`p` becomes *i*, so
the pointer stays on a queue while it is ready and in credit.
The picked queue *q* forms the port's candidate at *c* + 1 with two packets
when N\ :sub:`q` >= 2 and one otherwise, and those packets leave
N\ :sub:`q` at *c* + 1.
A free port that picks nothing has no candidate at *c* + 1.
A port that is not free does not pick and runs no round.
The picks read only the state at *c*, so a pick does not see the charges of
the candidate issued in the same clock, nor the packets that a cancel
returns.

Issue and grant lanes
~~~~~~~~~~~~~~~~~~~~~

At each clock *c*, every candidate of queue *q* is checked against the bits
of *c*.
It is *issuable as discards* when f\ :sub:`q`\ (c) = 1, *issuable as normal
grants* when f\ :sub:`q`\ (c) = 0 and e\ :sub:`q`\ (c) = 1, and is
*cancelled* otherwise.
A cancelled candidate's packets return to N\ :sub:`q` at *c* + 1.
How the candidate was picked does not matter, so a candidate picked for a
flush whose flush bit has fallen is issued as normal grants when its queue is
eligible, whatever its shapers and the strict-priority queues of its port.

The grant pointer walks the ports in the order A, A + 1, and so on,
wrapping at ``NUM_PORTS``, with three lanes.
Each issuable candidate that it meets while lanes remain takes as many lanes
as it has packets, or the lanes that remain, from the lowest free lane up.
A candidate that gets all its packets is *issued in full*.
A two-packet candidate that gets one lane issues one packet and keeps the
other as a one-packet candidate, and its port is not free.
When no port got a lane, A stays.
Otherwise, with *p* the last port in the walk that got a lane, A becomes *p*
when *p* kept a packet and *p* + 1, wrapping, when it did not.

Each packet issued at *c* is a grant on its lane at *c* + 1, with
``gnt_discard`` set for a discard.
Every grant, normal or discard, adds one to O\ :sub:`q` at *c* + 1.
A normal grant charges its queue's length estimate to the queue's deficit
and to both buckets (see Deficits and Shapers), and a discard grant charges
nothing.

Reports
~~~~~~~

Every grant must be answered by exactly one report for its queue, with
``rpt_discard`` equal to the grant's ``gnt_discard`` and ``rpt_bytes`` the
length of the packet, at least one clock after the grant and in any order
between grants.
A report lane presented at *c* with ``ready`` high is *applied* at *c* + 1.

At the clock *a* at which reports are applied, the lanes on each queue are
taken in lane order, and a lane is *accepted* when the number of lanes below
it that were accepted on the same queue is below O\ :sub:`q`\ (a).
An accepted report takes one from O\ :sub:`q` at *a* + 1.
A report that is not accepted is an unexpected-report event and has no
other effect.
A report with ``rpt_bytes`` of zero on a queue below ``NUM_QUEUES`` is a
zero-byte event, whether accepted or not, and counts as zero bytes.
An accepted report with ``rpt_discard`` low has the correction

   x = bytes + overhead - estimate

in bytes, with the overhead of OVERHEAD and the estimate of its queue, both
at *a*, and it adds its bytes to the queue's reported-bytes statistic.
An accepted report with ``rpt_discard`` high has no correction.

Deficits
~~~~~~~~

From *c* to *c* + 1, the deficit of a strict-priority queue becomes zero.
For a DWRR queue that is *idle* at *c*, with N\ :sub:`q`, O\ :sub:`q` and its
packets in its port's candidate all zero, a positive deficit becomes zero and
a negative one stays, so an idle queue hoards no credit.
Every other DWRR queue takes

   D(c + 1) = D(c) + r x quantum - m x estimate - X

saturated to the range of 24-bit two's complement, where r is one when the
queue adds its quantum in a round at *c*, m is the number of its normal
grants issued at *c* (0 to 2) and X is the sum of the corrections of its
reports accepted at *c*.
The sum is exact before it saturates, so the order of the terms does not
matter.
Shares are therefore shares of reported bytes plus overhead, and they are
exact in the long run whatever the estimate.

Shapers
~~~~~~~

Each queue and each port has a token bucket with an enable bit, a rate in
bytes per clock with 16 fraction bits (RATE, 8 integer and 16 fraction bits,
so ``0x682AAB`` is 104.17 bytes a clock, 400 Gb/s at 480 MHz) and a burst
size in bytes (BURST).
A bucket is a signed number of bytes with 16 fraction bits, 38 bits in all.
From *c* to *c* + 1 a disabled bucket becomes full (BURST x 2\ :sup:`16`).
An enabled bucket takes

   T(c + 1) = max(-2\ :sup:`37`, min(BURST x 2\ :sup:`16`,
   T(c) + RATE - 2\ :sup:`16` x (m x estimate + X)))

where, for a queue bucket, m and X are those of the deficit above, and for a
port bucket, m is the number of normal grants issued at *c* on the port
(all of one queue, so the estimate is that queue's) and X is the sum of the
corrections of the reports accepted at *c* on every queue of the port.
A shaper *conforms* at *c* when it is disabled or its bucket, with its
fraction bits, is above zero, so a bucket that reads as zero whole bytes can
conform.
A bucket keeps filling up to its burst while its queue is paused or idle.
A bucket is full after reset and stays full while disabled, so a shaper that
is enabled starts full.
The rates are of reported bytes plus overhead.

A bucket loses what it would gain above BURST, so a shaper holds its rate
only when BURST covers the gain from the pick that sees the bucket above
zero to the clock in which that pick's charge lands.
That takes 2 + H clocks, where H counts the clocks in which the candidate
waits for a lane or a DWRR round picks nothing, and each clock adds at most
RATE and the credits of three reports.
With C the largest amount by which an estimate exceeds its packet's bytes
plus OVERHEAD (zero when none does), the rate holds for a BURST of at least
(2 + H) x (RATE + 3 x C) bytes and an estimate of at least RATE + 3 x C.
H is zero for a strict-priority queue while at most two ports hold
candidates, and one for a lone DWRR queue at the reset quantum with an
estimate of 1,000 bytes and no credits, which gives 313 bytes at 400G.
Below that BURST the rate can be lower, by what the cap takes, and a BURST
of zero never conforms, so its queue or port is never granted.

Because the charge is made at issue, a pick can see a bucket or a deficit
before the charge of the candidate issued in the same clock.
A queue or a port can therefore be granted at most four packets beyond a
bucket at zero, the candidate issued in the clock in which the bucket falls
to zero or below and the candidate picked in that clock, each of two
packets, and each report then corrects its packet's charge from the estimate
to its length.
A candidate picked for a flush is outside this bound, because a flush pick
reads no shaper (see Issue and grant lanes).

Registers
~~~~~~~~~

The APB4 slave has the timing, strobes and error rules of the engine: one
wait state, writes taking effect at the end of the clock in which ``pready``
is high, reads returning the value of the first access clock, and
``pslverr`` for an address not in the map or a write to a read-only
register.
A write therefore takes effect in the clock after its access ends: a write
completing at *w* is used by the rules from *w* + 1.
The queue number *q* in an address is ``port * NUM_PRIOS + tc`` of the
configured size, and addresses of queues and ports beyond the configured size
are not mapped (at 2 x 2, queue 3 is at 0x1060 and 0x1080 is not mapped).

.. list-table:: Scheduler global registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x534C5301
     - block identifier
   * - 0x0004
     - PARAMS
     - RO
     - 
     - [7:0] NUM_PORTS, [15:8] NUM_PRIOS, [23:16] OUT_LIMIT
   * - 0x0010
     - OVERHEAD
     - RW
     - 20
     - [7:0] bytes added to every reported packet (preamble and gap)
   * - 0x0040
     - INT_STATUS
     - W1C
     - 0
     - [0] enqueue overflow, [1] unexpected report, [2] zero-byte report
   * - 0x0044
     - INT_ENABLE
     - RW
     - 0
     - same bits, ``irq`` is high while any enabled cause is latched
   * - 0x004C
     - STAT_CLEAR
     - WO
     - 0
     - [0] clears every statistic

.. list-table:: Per-port registers, at 0x0100 + 0x10 x p
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0
     - PORT_SHAPER
     - RW
     - 0
     - [0] port shaper enable
   * - 0x4
     - PORT_RATE
     - RW
     - 0x682AAB
     - [23:0] rate, bytes per clock, 16 fraction bits
   * - 0x8
     - PORT_BURST
     - RW
     - 16384
     - [19:0] burst in bytes
   * - 0xC
     - PORT_BUCKET
     - RO
     - 
     - P\ :sub:`p` in whole bytes (bits 37:16), sign-extended

.. list-table:: Per-queue registers, at 0x1000 + 0x20 x q
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - Q_CFG
     - RW
     - 0x1
     - [0] DWRR (0 is strict priority), [1] queue shaper enable
   * - 0x04
     - Q_QUANTUM
     - RW
     - 2048
     - [15:0] quantum in bytes, at least 256
   * - 0x08
     - Q_ESTIMATE
     - RW
     - 1024
     - [13:0] length estimate in bytes, at least 1
   * - 0x0C
     - Q_RATE
     - RW
     - 0x682AAB
     - [23:0] rate, bytes per clock, 16 fraction bits
   * - 0x10
     - Q_BURST
     - RW
     - 16384
     - [19:0] burst in bytes
   * - 0x14
     - Q_STATE
     - RO
     - 
     - [15:0] N\ :sub:`q`, [22:16] O\ :sub:`q`, [25:24] packets of *q* in
       its port's candidate
   * - 0x18
     - Q_DEFICIT
     - RO
     - 
     - D\ :sub:`q`, sign-extended
   * - 0x1C
     - Q_BUCKET
     - RO
     - 
     - T\ :sub:`q` in whole bytes (bits 37:16), sign-extended

A write to Q_QUANTUM whose resulting field is below 256 sets 256, and a write
to Q_ESTIMATE whose resulting field is zero sets 1, so zero is never a
quantum or an estimate.
A status register read returns the state of the first access clock.

A change under traffic acts on the next use of the register and never on a
pending candidate, which only the flush and eligibility bits at issue can
cancel.
A quantum acts at the next round, and a rate and a burst at the next bucket
update, so a burst written below the bucket cuts it in the update of
*w* + 1 and the bucket shows the cut from *w* + 2.
A queue switched to strict priority has a zero deficit from *w* + 2, and a
queue switched to DWRR starts from zero.
A shaper disabled at *w* is full from *w* + 2, and enabled it starts full.
The estimate and the overhead are read at issue and at the report, so a
report of a grant issued before a change corrects with the new value and
leaves the difference in the deficit and buckets.
Firmware should change them only while the queue has no outstanding grant.

Interrupts
~~~~~~~~~~

Each cause of INT_STATUS is latched at the end of the clock of its event, so
it reads as set from the next clock, and ``irq`` is high in every clock in
which a latched cause is enabled in INT_ENABLE.
A write of one at clock *w* clears a cause unless an event at *w* raises it
again.
The enqueue-overflow event is at the clock of the enqueue, and the report
events are at the clock at which the report is applied.

Statistics
~~~~~~~~~~

Each queue has three 32-bit statistics, which wrap from 0xFFFFFFFF to zero:
normal grants, discard grants and reported bytes.
A grant counts at the clock at which it is issued, one clock before it is on
the grant lanes, and a report at the clock at which it is applied.
An event at *e* counts from *e* + 1, so a read whose first access clock is
*c* returns the events of clocks up to *c* - 1.
A statistic is read and write: a write at *w* loads the bytes that
``pstrb`` selects, keeps the others as they were at *w*, and adds the events
of *w* on top.
A write of one to STAT_CLEAR at *w* clears every statistic in the same way,
so the events of *w* count.

.. list-table:: Scheduler statistics, read and write
   :header-rows: 1

   * - address
     - name
     - counts
   * - 0x4000 + 4 x q
     - GRANT_NORMAL
     - normal grants of queue *q*
   * - 0x4200 + 4 x q
     - GRANT_DISCARD
     - discard grants of queue *q*
   * - 0x4400 + 4 x q
     - REPORT_BYTES
     - bytes of the accepted normal reports of queue *q*

Contract with the engine and the queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The *eligibility lag* is two clocks.
``egr_eligible`` and ``egr_flush`` are registered at the block's boundary,
because the engine forms them in logic after its credit registers, and a
same-clock use would chain that logic into the issue.
A normal grant on the lanes at *g* is made only when ``egr_eligible`` of its
queue was high at *g* - 2 and ``egr_flush`` was low then, and a discard
grant only when ``egr_flush`` was high at *g* - 2.

With a queue manager that presents the release of a grant on the lanes at
*g* to the engine at *g* + Q, the system must allow for the following:

* the engine's credit thresholds and reserved credit are at least
  (Q + 4) x 3 x 63 cells, (lag + Q + 2) x 189, because the releases of
  *g* - 3 to *g* + Q are not yet in the vector that allowed the grant (with
  the engine's 12-bit credit registers, Q is at most 17);
* when ``egr_eligible`` of a queue is low from clock *c* on, normal
  releases of that queue can still reach the engine up to *c* + Q + 1, and
  when ``egr_flush`` rises at *c*, normal releases can still follow up to
  *c* + Q + 1;
* the pause response of the port is therefore longer by Q + 1 clocks, which
  the link partner's headroom must cover.

The scheduler assumes a report latency, from the grant on the lanes to its
report presented, of at most 29 clocks.
A grant at *g* is outstanding from *g* to *g* + L + 1 for a report at
*g* + L, so a queue granted two packets every clock holds 2 (L + 2)
outstanding grants, below OUT_LIMIT for L up to 29.
Longer latencies are allowed and lower a single queue's rate, and none is
lost.

Under these rules:

* a packet enqueued at *c* into an empty ready queue of a port with no
  candidate is granted at *c* + 3, when the ports ahead of it in the walk at
  *c* + 2 leave it a lane and the queue is a strict-priority queue or a DWRR
  queue whose deficit plus quantum is above zero;
* a DWRR queue in debt waits for the rounds that repay it, one a clock, so
  with a deficit D it is granted at *c* + 2 + *j* at the earliest, where *j*
  is the smallest count with D + *j* x quantum above zero;
* a single port can be granted two packets every clock, and three lanes are
  granted every clock while three or more ports hold issuable candidates;
* a port whose ready queues are all DWRR queues holds a candidate in every
  clock only while a round gives a queue enough credit for the estimates
  charged since the last round, up to three (a split candidate and the next
  one), so with a quantum below three estimates a port can miss a clock after
  a split;
* after a two-packet candidate is split over the last lane, its port comes
  first in the next clock, so two ports with two-packet candidates get 1.5
  grants a clock each;
* O\ :sub:`q` never exceeds OUT_LIMIT + 3, because a pick reads the count
  before the grants of the same clock.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - on
     - outcome
   * - enqueue lanes of one clock
     - one queue
     - all add, saturating at 65,535 with an enqueue-overflow event
   * - an enqueue and a pick
     - one queue
     - the pick reads the count before the enqueue
   * - an issue in full or a cancel, and the pick
     - one port
     - the port picks in the same clock, on the state before the issue
   * - a cancel and the pick
     - one queue
     - the returned packets count from the next clock; the pick does not
       choose the cancelled queue, which is neither flushed nor eligible
   * - an issue and the pick
     - one queue
     - the pick reads the deficit, buckets and counts before the issue
   * - candidates of several ports
     - the grant lanes
     - walk order from the grant pointer
   * - report lanes of one clock
     - one queue
     - lane order against the outstanding count before the clock's grants
   * - a report and a grant issued in one clock
     - one queue
     - both apply: the grant adds, the report takes from O\ :sub:`q`
   * - a round, a grant and reports
     - one deficit or bucket
     - all terms add exactly, then the result saturates or is capped
   * - a register write and the rules
     - one queue or port
     - the new value is used from the clock after the write
   * - a statistic write or clear and an event
     - one statistic
     - the events of the write's clock count on top
   * - an INT_STATUS clear and an event
     - one cause
     - the event wins
   * - APB accesses
     - one register
     - one transfer at a time, in order

Scheduler unit buses
~~~~~~~~~~~~~~~~~~~~

The units exchange the buses below, and the bound checkers read them.
Every unit has ``NUM_PORTS`` and ``NUM_PRIOS`` parameters and includes
``rtl/slb_sch_defs.vh``, and every vector is packed by index as at the top.
NQ is ``NUM_QUEUES``, NP is ``NUM_PORTS`` and NC is ``NUM_PRIOS``.
A signal without a stage suffix belongs to the clock in which it is used.
A suffix ``_s1`` marks a register of the block's input stage, which holds at
*c* what was presented at *c* - 1, and ``_s2`` the grant output registers.
Every unit also has ``clk`` and ``rst_n`` (the synchronized reset), and the
units that take lanes or APB transfers (``slb_sch_alloc``, ``slb_sch_queue``
and ``slb_sch_csr``) have ``ready``.

.. list-table:: ``slb_sch_alloc``, the input stage, the issue and the grant lanes
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``egr_eligible``, ``egr_flush``
     - in
     - NQ each
     - top ports
   * - ``rpt_valid``, ``rpt_queue``, ``rpt_bytes``, ``rpt_discard``
     - in
     - as the top
     - top ports
   * - ``cand_valid``
     - in
     - NP
     - v\ :sub:`p`
   * - ``cand_tc``
     - in
     - NP x PRIO_W
     - t\ :sub:`p`
   * - ``cand_pkts``
     - in
     - NP x 2
     - n\ :sub:`p`, 1 or 2 while valid
   * - ``cand_elig``, ``cand_flush``
     - in
     - NP each
     - e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c) of each port's candidate, low
       while v\ :sub:`p` is low
   * - ``elig_s1``, ``flush_s1``
     - out
     - NQ each
     - e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c)
   * - ``rpt_valid_s1``, ``rpt_queue_s1``, ``rpt_bytes_s1``,
       ``rpt_discard_s1``
     - out
     - as the top
     - report lanes applied at this clock, valid only if ``ready`` was high
       when presented
   * - ``issue_pkts``
     - out
     - NP x 2
     - packets of the port's candidate issued at this clock, 0 to 2
   * - ``issue_discard``
     - out
     - NP
     - the port's candidate is issuable as discards (f\ :sub:`q`\ (c))
   * - ``cancel``
     - out
     - NP
     - the port's candidate is cancelled at this clock
   * - ``free``
     - out
     - NP
     - the port is free at this clock
   * - ``gnt_valid``, ``gnt_queue``, ``gnt_discard``
     - out
     - as the top
     - grant lanes, ``_s2`` registers inside
   * - ``err_rpt_zero``
     - out
     - 1
     - a report with zero bytes is applied at this clock

.. list-table:: ``slb_sch_port``, one per port, the pick and the candidate
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``q_count_nz``, ``q_count_two``
     - in
     - NC each
     - N\ :sub:`q` > 0, N\ :sub:`q` >= 2, of the port's queues by class
   * - ``q_out_ok``
     - in
     - NC
     - O\ :sub:`q` < OUT_LIMIT
   * - ``q_in_credit``, ``q_credit_after_round``
     - in
     - NC each
     - D\ :sub:`q` > 0, D\ :sub:`q` + quantum > 0
   * - ``q_conform``
     - in
     - NC
     - the queue shaper conforms
   * - ``q_dwrr``
     - in
     - NC
     - Q_CFG bit 0
   * - ``q_estimate``
     - in
     - NC x EST_W
     - length estimates
   * - ``q_rpt_corr``
     - in
     - NC x 3 x CORR_W
     - each queue's report corrections by lane
   * - ``elig_s1``, ``flush_s1``
     - in
     - NC each
     - the port's slice of the sampled bits
   * - ``egr_eligible``, ``egr_flush``
     - in
     - NC each
     - the port's slice of the top ports
   * - ``port_conform``
     - in
     - 1
     - the port shaper conforms
   * - ``issue_pkts``, ``issue_discard``, ``cancel``, ``free``
     - in
     - 2, 1, 1, 1
     - the port's slice of the allocator's outputs
   * - ``cand_valid``, ``cand_tc``, ``cand_pkts``
     - out
     - 1, PRIO_W, 2
     - the candidate register
   * - ``cand_elig``, ``cand_flush``
     - out
     - 1 each
     - e\ :sub:`q`\ (c) and f\ :sub:`q`\ (c) of the candidate's queue, low
       while ``cand_valid`` is low
   * - ``pick_valid``, ``pick_tc``, ``pick_pkts``
     - out
     - 1, PRIO_W, 2
     - the candidate formed at this clock, the last three meaningful only
       while ``pick_valid`` is high
   * - ``pick_kind``
     - out
     - 2
     - 0 flush, 1 strict priority, 2 DWRR in credit, 3 DWRR after a round
   * - ``q_take``
     - out
     - NC x 2
     - packets leaving N\ :sub:`q` into the new candidate
   * - ``q_return``
     - out
     - NC x 2
     - packets of a cancelled candidate returning to N\ :sub:`q`
   * - ``q_round``
     - out
     - NC
     - the queue adds its quantum at this clock
   * - ``q_issue_normal``, ``q_issue_discard``
     - out
     - NC x 2 each
     - grants of each queue issued at this clock
   * - ``q_cand_pkts``
     - out
     - NC x 2
     - packets of each queue in the candidate register
   * - ``port_charge_pkts``, ``port_charge_bytes``
     - out
     - 2, EST_W
     - normal grants of the port at this clock and their queue's estimate
   * - ``port_corr``
     - out
     - 3 x CORR_W
     - corrections of the port's queues by lane, for the port bucket

.. list-table:: ``slb_sch_queue``, one per queue (parameter ``QUEUE_INDEX``)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``enq_valid``, ``enq_queue``
     - in
     - as the top
     - enqueue lanes, taken while ``ready`` is high
   * - ``take``, ``give_back``
     - in
     - 2 each
     - ``q_take`` and ``q_return`` of its port
   * - ``round``
     - in
     - 1
     - ``q_round`` of its port
   * - ``issue_normal``, ``issue_discard``
     - in
     - 2 each
     - its grants issued at this clock
   * - ``cand_pkts``
     - in
     - 2
     - its packets in the candidate register
   * - ``rpt_valid_s1``, ``rpt_queue_s1``, ``rpt_bytes_s1``,
       ``rpt_discard_s1``
     - in
     - as the top
     - report lanes applied at this clock
   * - ``cfg_dwrr``, ``cfg_quantum``, ``cfg_estimate``, ``cfg_overhead``
     - in
     - 1, QUANTUM_W, EST_W, OVERHEAD_W
     - settings
   * - ``count``, ``outstanding``, ``deficit``
     - out
     - COUNT_W, OUT_W, DEFICIT_W
     - N\ :sub:`q`, O\ :sub:`q`, D\ :sub:`q`
   * - ``count_nz``, ``count_two``, ``out_ok``, ``in_credit``,
       ``credit_after_round``
     - out
     - 1 each
     - flags for the pick
   * - ``rpt_corr``
     - out
     - 3 x CORR_W
     - correction of each lane accepted on this queue without discard, zero
       otherwise
   * - ``stat_bytes``
     - out
     - 16
     - bytes of this clock's accepted normal reports
   * - ``err_enq_full``, ``err_rpt_unexpected``
     - out
     - 1 each
     - events at this clock

.. list-table:: ``slb_sch_shaper``, one token bucket
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_enable``, ``cfg_rate``, ``cfg_burst``
     - in
     - 1, RATE_W, BURST_W
     - settings
   * - ``charge_pkts``, ``charge_bytes``
     - in
     - 2, EST_W
     - normal grants at this clock and the estimate of their queue
   * - ``corr``
     - in
     - 3 x CORR_W
     - accepted report corrections by lane, zero where none
   * - ``bucket``
     - out
     - BUCKET_W
     - the bucket
   * - ``conform``
     - out
     - 1
     - disabled or above zero

.. list-table:: ``slb_sch_csr``, registers, statistics and interrupts
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - APB4 slave ports
     - 
     - as the top
     - 
   * - ``q_count``, ``q_outstanding``, ``q_cand_pkts``, ``q_deficit``,
       ``q_bucket``, ``p_bucket``
     - in
     - NQ or NP x field
     - state for the read-only views
   * - ``ev_normal``, ``ev_discard``
     - in
     - NQ x 2 each
     - grants issued at this clock
   * - ``ev_bytes``
     - in
     - NQ x 16
     - ``stat_bytes`` of every queue
   * - ``ev_enq_full``, ``ev_rpt_unexpected``
     - in
     - NQ each
     - error events of every queue
   * - ``ev_rpt_zero``
     - in
     - 1
     - ``err_rpt_zero``
   * - ``cfg_dwrr``, ``cfg_q_shaper``
     - out
     - NQ each
     - Q_CFG bits
   * - ``cfg_quantum``, ``cfg_estimate``, ``cfg_q_rate``, ``cfg_q_burst``
     - out
     - NQ x field
     - per-queue settings
   * - ``cfg_p_shaper``, ``cfg_p_rate``, ``cfg_p_burst``
     - out
     - NP x field
     - per-port settings
   * - ``cfg_overhead``
     - out
     - OVERHEAD_W
     - OVERHEAD
   * - ``irq``
     - out
     - 1
     - top port
