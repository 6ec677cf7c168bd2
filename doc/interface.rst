Elsinore-PSRAMC interface specification
=======================================

Elsinore-PSRAMC connects two AXI4 slave ports to two independent x8 DDR
PSRAM channels. Each channel drives two chip selects through its own digital
PHY interface. An APB4 block holds the configuration, the command template
table, status and interrupts. The whole block runs on one clock, ``clk``,
at 333 MHz, with one reset.

This document states what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests. Where the RTL and
this document disagree, this document decides which one is fixed. The
microarchitecture is described in the architecture note, and the reasons for
several rules below are in the design review.

Besides the data path (both AXI ports, the XIP buffer, the decoder, the
channel queues, the sequencer, the read and write paths and the register
block), each channel trains its devices, keeps a stored set of codes per device
and CK ratio, and tracks the data eye with probes. A drift predictor turns
sensor codes into tap offsets, and a power manager puts the devices to sleep
and wakes them on ``pwr_req``.

Ports
-----

Every PHY output is driven from a flop. Inputs are synchronous to ``clk``
except ``rst_n`` and ``pwr_req``.

Clock, reset and miscellaneous
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - core, AXI, APB and PHY clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ`` is nonzero, from a flop, one
       cycle after ``IRQ`` changes
   * - ``pwr_req``
     - in
     - 1
     - SoC power request, asynchronous, four-phase with ``pwr_ack``
   * - ``pwr_ack``
     - out
     - 1
     - power acknowledge
   * - ``temp_code``
     - in
     - 10
     - temperature sensor code, sampled when ``temp_valid`` is high
   * - ``temp_valid``
     - in
     - 1
     - ``temp_code`` holds a new reading
   * - ``dft_cg_enable``
     - in
     - 1
     - forces every internal clock gate open, for scan. Tie low in function

XIP AXI4 port (read only)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``xip_arid``
     - in
     - 4
     - read ID, returned on ``xip_rid``
   * - ``xip_araddr``
     - in
     - 32
     - byte address
   * - ``xip_arlen``
     - in
     - 8
     - beats minus one
   * - ``xip_arsize``
     - in
     - 3
     - bytes per beat, 0 to 3 (1 to 8 bytes)
   * - ``xip_arburst``
     - in
     - 2
     - FIXED (0), INCR (1) or WRAP (2)
   * - ``xip_arlock``, ``xip_arcache``, ``xip_arprot``
     - in
     - 1, 4, 3
     - ignored
   * - ``xip_arvalid``, ``xip_arready``
     - in, out
     - 1, 1
     - AR handshake
   * - ``xip_rid``
     - out
     - 4
     - ID of the read being answered
   * - ``xip_rdata``
     - out
     - 64
     - read data, byte lanes by address as AXI4 defines
   * - ``xip_rresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR
   * - ``xip_rlast``
     - out
     - 1
     - last beat of the burst
   * - ``xip_rvalid``, ``xip_rready``
     - out, in
     - 1, 1
     - R handshake

System AXI4 port
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``sys_awid``, ``sys_arid``
     - in
     - 3
     - transaction IDs
   * - ``sys_awaddr``, ``sys_araddr``
     - in
     - 32
     - byte addresses
   * - ``sys_awlen``, ``sys_arlen``
     - in
     - 8
     - beats minus one
   * - ``sys_awsize``, ``sys_arsize``
     - in
     - 3
     - bytes per beat, 0 to 3
   * - ``sys_awburst``, ``sys_arburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``sys_awlock``, ``sys_awcache``, ``sys_awprot`` and the AR equivalents
     - in
     - 1, 4, 3
     - ignored
   * - ``sys_awvalid``, ``sys_awready``
     - in, out
     - 1, 1
     - AW handshake
   * - ``sys_wdata``
     - in
     - 64
     - write data
   * - ``sys_wstrb``
     - in
     - 8
     - byte strobes. A byte with its strobe low is not written
   * - ``sys_wlast``
     - in
     - 1
     - last beat. The port counts beats itself and does not check it
   * - ``sys_wvalid``, ``sys_wready``
     - in, out
     - 1, 1
     - W handshake
   * - ``sys_bid``, ``sys_bresp``
     - out
     - 3, 2
     - write response ID and response
   * - ``sys_bvalid``, ``sys_bready``
     - out, in
     - 1, 1
     - B handshake
   * - ``sys_arvalid``, ``sys_arready``
     - in, out
     - 1, 1
     - AR handshake
   * - ``sys_rid``, ``sys_rdata``, ``sys_rresp``, ``sys_rlast``
     - out
     - 3, 64, 2, 1
     - read response
   * - ``sys_rvalid``, ``sys_rready``
     - out, in
     - 1, 1
     - R handshake

APB4 port
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``apb_paddr``
     - in
     - 14
     - byte address. Bits [1:0] are ignored
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data, valid with ``apb_pready`` on a read, zero on an
       erroneous read
   * - ``apb_pready``
     - out
     - 1
     - high in the first access cycle of a write and in the second access
       cycle of a read (one wait state on reads). A read of the predictor
       tables takes two wait states
   * - ``apb_pslverr``
     - out
     - 1
     - error, valid while ``apb_pready`` is high

PHY interface (per channel)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Channel 0 uses the ``phy0_`` signals and channel 1 the ``phy1_`` signals.
The interface is counted in CK periods. In every cycle in which ``ck_en`` is
high the PHY emits one full CK period, rising edge first, and drives the two
beats given in that cycle. The PHY returns exactly one word for every period
it emitted, in order, flagged by ``rx_valid``. That word holds what the device
drove in answer to the period's two edges. It comes back a fixed number of
cycles after the ``ck_en`` cycle, the receive delay. The PHY model draws the
receive delay once per run between 4 and 10 cycles. Sub-period timing shows
only as the position of the data eye in strobe taps.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``ck_en``
     - out
     - 1
     - emit one CK period starting in this cycle
   * - ``ck_div``
     - out
     - 1
     - 0: period of 2 ``clk`` cycles (166 MHz), 1: period of 4 cycles
       (83 MHz)
   * - ``cs_n``
     - out
     - 2
     - chip selects, bit 0 for local CS 0 (global CS ``2*ch``), bit 1 for
       local CS 1 (global CS ``2*ch+1``)
   * - ``dq_out``
     - out
     - 16
     - [7:0] rising-edge beat, [15:8] falling-edge beat
   * - ``dq_oe``
     - out
     - 1
     - controller drives DQ for this period
   * - ``rwds_out``
     - out
     - 2
     - write masks, bit 0 for the rising beat, bit 1 for the falling beat, 1
       masks the byte
   * - ``rwds_oe``
     - out
     - 1
     - controller drives RWDS for this period
   * - ``rx_valid``
     - in
     - 1
     - one returned word
   * - ``rwds_in``
     - in
     - 2
     - RWDS level at the rising (bit 0) and falling (bit 1) beat of the
       returned period
   * - ``dq_in``
     - in
     - 16
     - bytes captured at those beats with the current codes, [7:0] rising
   * - ``strobe_code``
     - out
     - 8
     - RWDS strobe delay, 0 to 255 taps
   * - ``deskew_code``
     - out
     - 40
     - DQ[i] deskew in bits [5i+4:5i], 0 to 31 taps

``dq_out``, ``dq_oe``, ``rwds_out`` and ``rwds_oe`` are only meaningful in a
cycle with ``ck_en`` high. The PHY model holds its tap size within 28 to 52 ps
(40 ps nominal), and the strobe insertion offset, eye width and per-DQ skew
ranges are given in the verification plan.

AXI transactions
----------------

Bursts and sizes
~~~~~~~~~~~~~~~~

Both ports accept INCR bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 or
16 beats, with a size of 1, 2, 4 or 8 bytes. Narrow transfers and unaligned
INCR start addresses are accepted. A burst must not cross a 4 KB boundary,
and a WRAP burst must start on a multiple of its size, as AXI4 requires. A
burst that breaks one of these rules (the reserved burst type, a size above 8
bytes, a WRAP of another length or with an unaligned start, an INCR that
crosses 4 KB) is answered with SLVERR and does not reach a device. On both
ports an address in no region takes precedence and gives DECERR.

A FIXED burst is answered with SLVERR on every beat (or on B) and does not
reach a device. Exclusive accesses are run as normal accesses and answered
OKAY, never EXOKAY.

Each burst becomes one byte range on one device:

* INCR: from the start address ``A`` to ``align_down(A, size) +
  (len+1) * size - 1``.
* WRAP: the container of ``(len+1) * size`` bytes, aligned to its size,
  walked from ``A`` in wrap order. A container of 8 bytes or less is read or
  written as one linear access of the whole container.

A read returns the bytes of its range, each beat on the byte lanes that AXI4
assigns to its address. Lanes outside the beat's bytes carry unspecified data.
A write writes exactly the bytes of its range whose strobe is high.

Address decode
~~~~~~~~~~~~~~

Each global CS ``c`` (0 to 3, on channel ``c >> 1``) has a region of ``4 KB <<
SIZE_LG`` bytes starting at ``BASE``. Bits of ``BASE`` below the region size
are ignored, so a region is always aligned to its size. A transaction belongs
to the region that holds its start address. When regions overlap, the lowest
CS index wins. Because a burst never crosses 4 KB and a region is at least
4 KB and aligned, a burst never spans two devices. The byte offset inside the
device is ``address & (size - 1)``.

Decode, including the ``EN`` and ``VALID`` checks, uses the configuration
active in the cycle the address is accepted (AR or AW handshake), and a piece
that a commit or a ratio switch leaves without ``EN`` or ``VALID`` is refused
later, as Maintenance operations and commits describes. Firmware
changes ``BASE``, ``SIZE_LG`` or ``EN`` of a CS, or clears its
``STROBE.VALID``, only while no traffic to the old or the new region is
outstanding.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Case
     - Response
     - Device access
   * - Start address in no region
     - DECERR
     - none
   * - FIXED burst
     - SLVERR
     - none
   * - Region hit, but its CS has ``CFG.EN`` = 0 or ``STROBE.VALID`` = 0
     - SLVERR
     - none
   * - RWDS timeout on a traffic read
     - SLVERR from the first buffer word with a missing byte to the end of
       the transaction. On the XIP port only the beats served from the line
       whose fill timed out.
     - burst ended, later pieces skipped
   * - Any other transaction
     - OKAY
     - yes

A read answered locally (DECERR or SLVERR) returns ``len+1`` beats with the
error response and unspecified data (the XIP port returns zero). A write answered locally still takes all
its W beats, discards them and then gives B with the error. On a read that
times out, the beats before the failing word return OKAY with correct data.
The device stays in service after a timeout, and later transactions are
served normally.

Outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~

* The XIP port accepts up to 4 reads. It answers them in AR order, whatever
  their IDs, and never interleaves the beats of two reads.
* The system port accepts up to 8 reads and 8 writes. A read is outstanding
  until its last R beat and a write until its B handshake. R beats of
  different transactions are never interleaved.
* ``sys_wready`` stays low for a beat until the AW of its transaction has been
  accepted. W beats belong to writes in AW order, as AXI4 requires.
* Strobes on byte lanes outside a beat's own bytes are ignored.
* The system port gives B in AW order over all IDs, which is stricter than
  AXI4 asks. An AR or AW held for the same-ID rule also holds every later AR
  or AW of that port.
* On the XIP port, on a hit, ``xip_rvalid`` rises at the third rising edge
  of ``clk`` after the edge that completes the AR handshake, and then one
  beat per cycle, also across lines. A miss on the
  first line of a queued read is requested when that read is accepted, so the
  fills of queued reads overlap.

Write acceptance
~~~~~~~~~~~~~~~~

A write is cut into chunks at 512-byte-aligned device offsets. A chunk enters
its channel queue only once all of its data is in the write buffer, and B is
given after the last chunk has entered the queue (a posted write). A write
whose W data has not arrived therefore holds no queue entry, and reads keep
flowing on both ports while a master withholds W. A master may send the W
data of a write only after it has seen the R data of a later read. This case
must not hang (design review DR-16).

Ordering and meeting points
---------------------------

These rules cover every place where two requests can meet on one address or
one resource. Where a rule says the order is free, the testbench model must
accept every outcome it lists.

Same ID
~~~~~~~

* System reads of one ID return their R bursts in AR order, also when they
  go to different channels. A read of an ID that still has reads outstanding
  on the other channel is held until those have returned their last beat.
* System writes of one ID give B in AW order. A write of an ID that still
  has writes outstanding on the other channel is held until their B, so
  writes of one ID reach each device in AW order. Across the two channels
  they may land in either order.
* A transaction answered locally (DECERR or SLVERR) keeps its place among
  transactions of its ID: its R beats or its B come after those of every
  earlier transaction of the same ID. It takes no queue entry and no device
  time. Apart from that it is ordered like any other transaction of its
  port: its B keeps its place in AW order over all IDs, and while its AR or
  AW waits for earlier transactions of its ID it holds every later AR or AW
  of the port, as given under Outstanding transactions. Because W beats
  arrive in AW order, its B never delays the B of a later write.
* R bursts of different IDs may return in any order. On the system port B
  follows AW order, and on the XIP port R follows AR order.

Same address, system port
~~~~~~~~~~~~~~~~~~~~~~~~~

* Every write reaches its device exactly once. Two writes that overlap reach
  the device in the order their chunks entered the queue. A write whose AW is
  accepted after the B of another overlapping write lands after it.
* A read whose AR is accepted after the B of an overlapping write returns the
  write's data. The queued write is promoted ahead of waiting reads.
* A read whose AR is accepted before that B returns, for each 512-byte chunk
  of the write, either all old or all new bytes of that chunk.
* A write that overlaps a read accepted before it never changes what that
  read returns once the read's entry is queued.

XIP port against system writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* An XIP read whose AR is accepted after the B of an overlapping system write
  returns the new data.
* An XIP read accepted before that B returns, for each 64-byte line, either
  all old or all new bytes of that line. A 128-byte wrap that starts mid-line
  visits its first line twice, and its return reads the line it bound on the
  first visit, stale or not.
* XIP lines are invalidated in the cycle each write chunk enters its queue,
  not when the AW is accepted. A line filled or read out at that moment is
  marked stale. It serves the XIP reads already waiting on it, is never hit
  again, and is freed after its last reader (design review DR-01).

XIP reads among themselves
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Two XIP reads of one line share its fill unless a write made the line
  stale in between. System reads never use XIP lines.
* Prefetch changes neither data nor order. It may add device reads of lines
  that are never requested, at most ``CTRL.PF_DEPTH`` lines beyond a line
  that was requested, and never outside the CS of that line.
* A line fill that ends in an RWDS timeout answers its waiting readers with
  SLVERR on the affected beats and is never hit again.

Two channels
~~~~~~~~~~~~

The channels run independently. Transactions of different IDs on different
channels complete in any order, and the R channel of the system port takes
whole transactions from either read buffer in any order. Only the same-ID
rules above link the channels.

Maintenance operations and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A maintenance operation started through ``MNT`` is accepted only for a CS
  that is disabled (active ``EN`` = 0) and has no commit pending, so no
  queued traffic of that CS can meet it. It runs between two bursts of its
  channel and never inside one. Traffic of the other CS of the channel waits
  for it and is otherwise unaffected. An enabled device is reconfigured
  through a commit with ``COMMIT.SEND``, which drains the queue first.
* A commit is one step per channel (design review DR-15). Once its CS is
  neither training nor inside a sleep cycle, no new write chunk of the
  channel starts its data. Once every chunk whose data had started has
  entered the queue, the channel stops taking entries, the decoder holds
  new entries for it and the queue drains until the channel is idle. A
  commit that enables a CS in power state 2 (possibly asleep) then has the
  power manager wake it. The configuration template is
  sent if the commit asked for it, the shadow values become active for the
  committed CS, and a commit that changes the CK ratio runs the ratio switch
  before it ends. Traffic held during the commit resumes after it.
* Every entry that was in the queue when the commit began runs with the old
  settings. A transaction accepted after the APB write to ``COMMIT`` runs
  with the old settings if it enters its queue before the commit holds the
  channel, and otherwise with the new device settings, or the old ones if the
  commit is refused. Its
  address decode uses the map active when it was accepted, which is why
  firmware changes a region only with no traffic to it outstanding.
* When an applied commit changes ``BASE``, ``SIZE_LG`` or ``EN`` of its CS,
  every XIP line is marked stale in the cycle the new values become active.
  A stale line serves the XIP reads already waiting on it, is never hit
  again, and is freed after its last reader, as for a system write. A line
  allocated in that cycle, or later for an XIP read decoded before the commit
  applied, is stale from the start. A refused commit, or one that changes
  only other fields, marks nothing. A
  transaction accepted before that write but not yet queued (a read behind
  its ID, a write still waiting for data, the line fills of an XIP read) may
  run with either, but ``EN`` and ``VALID`` of its CS are checked again when
  each read or line fill enters its queue and when the data of each write
  chunk starts, and a piece that finds either at 0 gets SLVERR and does not
  reach the device.
* A commit holds both CS of its channel, also when only one CS is committed.
* Live codes change only between bursts. Every burst takes the codes of its
  CS when it starts, whether firmware, training, a stored-set load or the
  tracker changed them last, and a running burst keeps its codes.
* A burst other than a pattern read or a wake pulse carries the codes its CS
  has in the cycle before its CS# falls. A firmware write of ``STROBE`` or ``DESKEW``
  belongs to the CS from the cycle after its access cycle, so every burst
  whose CS# falls two or more cycles after the access cycle carries it. A
  training result or stored-set load belongs to the CS from the cycle in
  which the training engine hands it to the tracker, and an apply of the
  tracker's estimate (at a wake, a switch or a verify move) from the cycle
  after the tracker takes the estimate. These changes reach the PHY a few
  cycles later, and CS# of a burst of that CS is held high until they do: at
  most 2 cycles longer for a firmware write, 3 for a training result or load
  and 5 for an apply. Pattern reads and wake pulses are never held.

Training, sleep, commits and maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Power-manager ops, training and verify reads, ``MNT`` ops and tracker probes
share one maintenance slot per channel, granted in that order of priority. A
maintenance op runs between bursts and is never placed inside one.

* Training requested while writes are queued and the XIP port is mid-burst.
  The training waits for the running burst and every piece chained to it. No
  new traffic op of that channel starts while it runs, and the queued traffic
  of both CS waits behind it and resumes in its normal order afterwards. The
  XIP burst completes with correct data, and every queued write reaches its
  device exactly once and in queue order. The other channel is not affected.
* Training and sleep. A training that runs or is queued when ``pwr_req``
  rises finishes before the entry starts. A training requested from
  ``pwr_req`` rising until ``pwr_ack`` falls waits until the wake has ended
  and then runs. ``pwr_req`` passes a two-flop synchronizer, so a request in
  the first three cycles after it rises may instead run before the entry.
* ``MNT`` and training never meet on one CS, because ``MNT`` takes only a
  disabled CS and a training start for a disabled CS fails with NOT_READY.
  An ``MNT`` op on the other CS of the channel waits for the slot and may run
  between two pattern reads of the training.
* Commit and training. A commit waits until its CS has no training or verify
  running or queued before it holds the channel, and it applies only in a
  cycle in which that still holds. A training requested while a commit holds
  the channel still runs, because the hold stops traffic and not maintenance,
  and the commit applies after it ends. Training of the other CS of the
  channel does not delay the commit.
* Commit and sleep. A commit does not take its channel during a sleep cycle,
  from ``pwr_req`` rising until ``pwr_ack`` falls, so a commit requested in
  that time waits until ``pwr_ack`` has fallen. A commit that switches the
  ratio of a CS also waits while that CS is entering sleep or waking. When
  ``pwr_req`` rises while a commit holds its channel, the commit's progress
  decides the order:

  - A commit still draining lets go of its hold, because the entry waits for
    the traffic held behind it. That traffic then runs with the old settings,
    although it was accepted after the write to ``COMMIT``. The commit takes
    the hold again once ``pwr_ack`` has fallen, drains again, and only then
    wakes, sends and applies. An enable whose wake the power manager has not
    started yet does the same.
  - A commit past its drain (its wake started, or sending its template,
    applying or running a ratio switch) finishes first, and its apply may
    fall inside the entry's drain. The entry waits for its wake and its
    switch. An enable whose short verify has not started ends without it,
    because the entry puts the newly enabled CS to sleep and the wake
    verifies it.
  - The entry starts its ops only once no commit holds a channel, so a
    commit past its drain always applies before the first sleep op.
  - ``pwr_req`` falling before ``pwr_ack`` has risen changes none of this,
    because the entry completes and the exit follows before the hold is
    taken again.

* Tracker probes are picked only in an idle slot, or at a burst boundary
  once a probe has starved, and a picked probe runs at the next burst
  boundary once the probe allowance covers it. No probe runs while a
  training, verify or ``MNT`` op runs on the channel or its CS is asleep.

Reset
-----

The block has one clock domain and one reset. ``rst_n`` resets every control
flop asynchronously. Its release is synchronized with two flops, so the logic
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.

While the logic is in reset no port accepts a transfer. ``xip_arready``,
``sys_awready``, ``sys_wready``, ``sys_arready`` and ``apb_pready`` are low,
``xip_rvalid``, ``sys_rvalid``, ``sys_bvalid``, ``irq`` and ``pwr_ack`` are low,
and every PHY channel has both ``cs_n`` bits high, ``ck_en``, ``dq_oe`` and
``rwds_oe`` low, ``ck_div`` low, ``strobe_code`` 0 and every deskew code 16.
A master may present a transfer in the first cycle after reset ends. It is
accepted as soon as the port raises its READY, with no extra delay required.

A reset in mid-traffic drops every outstanding transaction without a response.
A burst running on a PHY is cut, since ``cs_n`` rises as reset asserts. Words
that the PHY still returns for that burst are dropped, and the first burst
after reset starts at least 31 cycles after reset ends, the longest receive
delay the channel allows for. The
device contents of a write that was accepted but had not completed on the
device are undefined afterwards. All other device contents are kept.

After reset every register holds its reset value and every CS is disabled.
``PWR_STATUS`` shows every CS as possibly asleep (state 2), because the
controller cannot know the device state. A commit that enables a CS in state 2
first has the power manager send the wake pulse and wait the full wake time,
both taken from the values being committed, and only then sends the
configuration template and applies (design review DR-14). The state becomes 0
(awake), so firmware needs no wake of its own before enabling a device. When
the live codes are VALID and TRACKED at that point, a short verify follows the
apply as for any enable (see Commit). An
``OP_WAKE`` through ``MNT`` on a disabled CS also marks it awake once its
active ``WAKE_TIME`` has passed after the pulse, and a later enable then sends
no second pulse. Every op to the CS is held until then. From the end of the
pulse of an ``OP_WAKE`` sent through ``MNT`` until its wake time has passed
the CS shows state 3. A commit drains only after the ``MNT`` op has ended, so
an enable commit written during the pulse or the wake time sends no pulse of
its own. A commit with
``COMMIT.SEND`` that enables the CS during that time therefore completes only
after it, and traffic to the other CS of the channel waits in its queue.

PHY behaviour of a burst
------------------------

One op is one CS# assertion, or one extension of a running burst (a chained
piece). A channel runs one burst at a time. Every cycle count below is in
``clk`` cycles, and ``K`` is the period length, 2 when ``ck_div`` is 0 and 4
when it is 1.

Timing of a burst
~~~~~~~~~~~~~~~~~

* CS# falls one cycle before the first ``ck_en`` of the burst.
* ``ck_en`` is then high every ``K`` cycles, with no gap, until the last
  period of the burst. The only exception is a held period of a resume
  burst at a page end (see Data phase), a ``K``-cycle slot with CS# low and
  no ``ck_en``. Periods follow in this order:

  * CA: ``BEATS/2`` periods of the template.
  * Latency: none for a register write or a wake. In fixed-latency mode
    ``2*LAT`` periods. In variable-latency mode ``LAT`` periods, or ``2*LAT``
    when RWDS was high in a returned CA period.
  * Data, as given below.

* CS# rises in the cycle after the last period ends. CS# is therefore low for
  ``(periods + held)*K + 1`` cycles, which never exceeds ``TIMING.CS_MAX``.
* After a burst both CS# stay high for at least ``TIMING.HMIN`` cycles of the
  CS that ended it, and at least one cycle.
* ``ck_en`` is never high while both CS# are high.
* ``ck_div``, ``strobe_code`` and ``deskew_code`` change only while both CS#
  are high and every emitted period's word has returned. A register write or
  traffic burst carries the ratio of its CS and the codes given under
  Maintenance operations and commits, and a pattern read the ratio of its CS
  and the codes it brings. A wake pulse changes none of the three, so it
  carries the ratio and codes of the channel's previous burst, or their
  reset values if it is the channel's first.

In variable-latency mode the device holds RWDS steady through the CA phase.
The sequencer takes the collision level from the CA periods whose words have
returned by the end of the first latency count. Because the receive delay is
shorter than the CA phase plus three periods, the first CA period is always
back in time.

Command-address phase
~~~~~~~~~~~~~~~~~~~~~

The CA beats come from the op's template entry. The 64-bit CA vector is the
entry's constant CA bits with the device word address (byte offset >> 1) ORed
in: word address bits ``[LO_W-1:0]`` at CA bits ``[LO_POS+LO_W-1:LO_POS]``,
and the next ``HI_W`` bits at ``[HI_POS+HI_W-1:HI_POS]``. Firmware keeps the
constant bits at the address positions zero. Beat 0 is CA[63:56], beat 1 is
CA[55:48], and so on. Period ``i`` of the CA phase carries beat ``2i`` on
``dq_out[7:0]`` and beat ``2i+1`` on ``dq_out[15:8]``. ``dq_oe`` is high and
``rwds_oe`` low in every CA period.

The template is chosen as follows:

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - Op
     - Entry
     - Address in the CA
   * - Read, linear piece
     - 0 (RD)
     - first word of the piece
   * - Write, linear piece
     - 1 (WR)
     - first word of the piece
   * - Read with a device wrap command
     - 2 (WRAP_RD)
     - word holding the first byte in wrap order
   * - Write with a device wrap command
     - 3 (WRAP_WR)
     - same
   * - Pattern read (training, probe, verify)
     - 4 (PAT_RD)
     - as given by the requester
   * - Register write through ``MNT``
     - ``MNT.TMPL``
     - zero
   * - Configuration template of a commit
     - 8 + global CS
     - zero

A wrap burst uses a device wrap command only when its CS has
``CFG.WRAP_MODE`` = 1 and ``CFG.WRAP_LG`` equals the burst's container size.
Otherwise it runs as linear pieces that end at the container end and resume
at the container base.

Data phase
~~~~~~~~~~

Data starts in the first period after the latency.

* Writes: every data period carries the device word's even byte on
  ``dq_out[7:0]`` and its odd byte on ``dq_out[15:8]``. ``dq_oe`` and
  ``rwds_oe`` are high. ``rwds_out`` bit is 1 for every byte that is not
  written: an odd start byte, an odd end byte, and every byte whose strobe was
  low. There is one data period per device word of the piece.
* Reads and pattern reads: the sequencer emits one period per device word of
  the piece, which is ``(A[0] + N + 1) / 2`` periods rounded down for a piece
  of ``N`` bytes at byte offset ``A``. After that it emits further periods
  only while at least two bytes of the burst's device words are still owed,
  or while one is owed that belongs to the burst and the next device word
  lies in the same page (or the burst is a device wrap). Every word still in
  flight counts here as two delivered bytes, so a pause in the last words of
  a burst can leave its piece short. The burst that resumes a piece right
  after a traffic read burst that ended short without a timeout (a resume
  burst) also emits further periods while any byte of its pieces has not
  returned, as long as the device would stay inside the page even if every
  word in flight brought two bytes.
  When a resume burst has no such period left because its periods reach the
  page end, it holds instead of ending. While a word of the burst is still in
  flight it emits no period and keeps CS# low (a held period), and it emits
  the next period as soon as the returned words leave room in the page.
  It holds at most until the first period boundary that comes three or more
  cycles after the ``rx_valid`` cycle of its last word in flight. If the
  device then sits on the last byte of the page, and that byte is owed and
  is the burst's last byte, the burst emits one more period. Its first beat brings that byte and its second beat
  reads the first byte of the next page, which the read path drops. This is
  the only beat of any burst past a page end. A resume burst therefore ends
  short only at the CS# limit or on a timeout. Held periods count towards the
  CS# limit like emitted ones. Every other burst emits a period or raises CS#
  at each period boundary. A burst ends when the next period would break the
  CS# limit (at most ``(CS_MAX - 1) / K`` periods, held ones included,
  rounded down) or when the RWDS timeout fires. A piece that ends short is
  resumed later by a new burst that starts at its first missing byte.
  ``dq_oe`` and ``rwds_oe`` are low.
* Register write: one period right after the CA phase, with the template's
  ``REG_DATA[15:8]`` on ``dq_out[7:0]`` and ``REG_DATA[7:0]`` on
  ``dq_out[15:8]``. ``dq_oe`` is high, ``rwds_oe`` low.
* Wake: CS# low for ``WAKE_PULSE`` cycles with no ``ck_en`` and no drive.
* A chained piece adds its data periods directly after those of the running
  piece, with no new CA and no latency. It always starts on an even byte.

Read data window and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Returned words are numbered from 0 for the first CA period. For a read the
controller ignores RWDS in returned words before index ``CA + LAT`` and takes
the level before that window as 0. From there it takes one byte for every
RWDS level change, comparing beat 0 of a word with beat 1 of the word before.
A word without a change (a pause) carries no byte.

The RWDS timeout counts returned words that bring no byte of the piece's own
range. It starts at word ``CA + LAT`` in variable-latency mode without a
refresh collision, and at word ``CA + 2*LAT`` otherwise. It restarts on every
word that brings such a byte, so the dropped even byte of an odd start and
bytes past the piece do not restart it. Words that return after every piece
of the burst is complete are not counted. When it reaches
``TIMING.TIMEOUT`` words, the burst ends, the missing bytes of the
transaction are answered SLVERR, ``ERR.TIMEOUT[ch]`` is set, and the interrupt
is raised if enabled.

Every burst starts its count at zero, except a resume burst that follows a
resume burst which ended short with no word that brought a byte. It
continues the count of that burst. Because a resume burst runs on through
its pauses, at a page end too, a read whose pauses each stay shorter than
``TIMEOUT`` words completes, as long as the CS# limit leaves the resume
room to sit out its pause. Inside the page a resume clocks through a pause
back to back. Once the device sits on the last byte of the page, it emits
one period per round trip, so every two further pause beats cost
``K*ceil((R + 3)/K)`` cycles of CS# low time, with ``R`` the receive delay.
A resume that the limit cuts there before the pause is over gets no byte,
and a device that pauses as long in every burst then ends the read in a
timeout. A held period returns no word and adds nothing to the count.

A resume burst of a device that never drives RWDS runs on until its count
reaches ``TIMEOUT``, and one cut at the CS# limit passes its count on, so
such a read always ends in a timeout and never makes a piece resume for ever
(design review DR-09).

When a read burst ends short, only the piece that was receiving takes the
result: a timeout, or a cut with the bytes it received. Every piece chained
behind it completes as a cut with no byte, and its transaction stays healthy.
A piece resumes at its first missing byte. Bytes are counted in the piece's
own range, so a piece with an odd start that is cut resumes at the first byte
it did not return.

Splitting
~~~~~~~~~

A piece ends at the first of: the end of its transaction (or chunk), the next
page boundary (``2^PAGE_LG`` bytes), the CS# limit, 128 buffer words, the read
buffer space reserved for it, or the container end of a linear-mode wrap. The
CS# limit allows a burst, chained pieces included,

.. code-block:: text

   P = CS_MAX >> (1 + CK_DIV)                  periods
   D = P - (CA_PERIODS_MAX + 2*LAT + TAIL)     data periods, CA_PERIODS_MAX = 4, TAIL = 1

so a burst carries at most ``2*D`` bytes counted from its even start.
Pieces of one transaction reach the device in byte order. Pieces never cross a
page boundary, and a burst reads past one only in the single dropped beat that
Data phase gives.

Chaining
~~~~~~~~

The channel keeps CS# low and extends a running burst with the next queued
entry of the same direction only when all of these hold:

* same CS, and the entry starts exactly where the burst ends, on an even
  byte (DR-02);
* the entry depends on no older queued entry, and a chained write has no
  older overlapping read pending (DR-03);
* neither the running op nor the entry uses a device wrap command (DR-07);
* the candidate is the next piece of the running entry, or the first piece
  of another entry only when the running piece is the last piece of its own
  entry, so the pieces of one transaction run before any later transaction
  of the same direction starts;
* the candidate does not start on a page boundary, because the burst would
  then cross into the next page;
* the longer burst still obeys every split rule.

An unchained op is handed to the sequencer only once the running burst has
ended.

Training
--------

A training finds the codes of one CS. Each channel trains one CS at a time,
and the two channels train in parallel. The training takes its channel
between bursts as described under the ordering rules. Every read is a pattern
read (template 4) at device word 0 whose data goes to the comparator, so no
user data is touched. Steps 1 to 4 read 16 bytes and step 5 reads 8 bytes.
The expected bytes are PATTERN0 to 3. With a compare shift of 0, byte ``i``
of the read is checked against pattern byte ``i``. A shift of +1 checks it
against pattern byte ``(i + 1) mod 16`` and a shift of -1 against
``(i - 1) mod 16``. With a shift of +1 byte 15, and with a shift of -1 byte
0, is not compared. Each read carries its own codes, and the training changes
the live codes of the CS only when it ends. The tracker keeps moving S of a
tracked CS while it trains, and a failed training leaves S where the tracker
moved it. A training latches the ratio
of its CS, and so the stored set it will write, when it starts.

A training is started by ``TRAIN.START[c]`` or by ``TRAIN.ALL``, which starts
every CS whose active ``EN`` is 1. Requests queue per CS and run in CS order.
A start for a CS whose training is still queued joins that request, so the CS
trains once. A start for a CS whose training has left the queue and runs
queues one more training of the CS, and a start in the cycle the training
leaves the queue may do either. A start in the cycle in which a training of
the CS ends is a new request. ``TRAIN.START[c]`` reads 1 until the training
that the write started or joined has ended and no other job of the training
engine (a verify, a switch, a window measurement or a retraining) is queued
or running for the CS. Firmware that waits for the bit to fall therefore also
waits for that work, which ends within its own stated time.
A start for a disabled CS fails at once with NOT_READY and nothing is sent. A
request for a CS that is not awake (``PWR_STATUS`` state other than 0) waits
until its wake has ended. Traffic to a CS that trains waits in its queue and
is not refused. A CS whose ``STROBE.VALID`` is 0 still answers SLVERR, and a
successful training sets VALID. Variable-latency devices are trained like any
other, and a refresh collision only lengthens a read.

A 16-byte pattern read must fit under the CS# limit, so training needs
``CS_MAX >= (CA + 2*LAT + 8 + 6) * K`` cycles, with CA the CA periods of
template 4 and K the period length. A training read that the CS# limit cuts
counts as a failing read, and in step 5 as a read in which no byte matched.

Steps
~~~~~

1. Taps per CK. Always at clk/2, whatever the ratio of the CS. Only DQ0 is
   judged, so a read passes when DQ0 matched in every byte, and both edges of
   a pair belong to one window of one DQ. The intended beat is read with every
   deskew code at 16. The strobe is swept upwards from code 0 in steps of 8
   with compare shift 0 until a read fails after a pass. A binary search
   between that pass and that failure (three reads) gives the late edge L of
   the intended beat.

   The next beat is then read with shift +1 and every deskew code at 0, where
   a code samples 16 taps later than at deskew 16. Its sweep goes up in steps
   of 4 on the codes ``4k + 3``, from the first such code at or above
   ``L - 12`` (4 taps above L) up to 255. When its first read fails, the
   window was a stray pass of the intended beat, and the sweep returns to
   shift 0, deskew 16 and steps of 8 at code ``L + 4``. The window of shift +1
   ends at two failing reads in a row, and a binary search (two reads)
   between its last pass and the first of those failures gives its late edge
   ``L1``. Taps per beat is ``L1 + 16 - L``. The neighbouring beats keep the
   step of 4 because DQ0 in the noisy zone below the window of the beat after
   the next one can still take the next beat, and a step of 8 can land there
   past the two failing reads. Two failures are needed because DQ0 can miss
   for two taps at the early edge of the next beat's window, and the sweep
   ends on code 255 so that its last two reads are a full step apart.

   When the window of shift +1 is still open at code 255, or the sweep of the
   intended beat reaches code 255 without a failure after a pass, the early
   edge E of the intended beat is found by a binary search (three reads)
   between its first pass and the read before it. The previous beat is then
   read with shift -1 and every deskew code at 31, where a code samples 15
   taps earlier. Its sweep goes down in steps of 4 on the multiples of 4, from
   the first one at or below ``min(E + 11, 255)`` (4 taps below E) down to 0.
   Its window ends at two failing reads in a row after a pass, and a binary
   search (two reads) gives its early edge ``E1``. Taps per beat is
   ``E + 15 - E1``. NO_CK ends the step when the intended beat never passes
   or passes at code 0, when ``L + 4`` of a stray window lies above 255, and
   when the sweep of the previous beat fails twice before a pass or reaches
   code 0 with its window open.

   Taps per CK is twice taps per beat, and the clk/4 value is four times taps
   per beat. The next beat closes while ``L + taps_per_beat`` stays below
   about 263 and the previous beat while ``E - taps_per_beat`` stays above
   about -8, so every window of DQ0 within codes 4 to 251 gives taps per CK
   when it is at most 55% of a beat wide at 28 ps, 70% at 30 ps and 80% from
   32 ps.
2. Round trip. The cycles from the ``ck_en`` of the first CA period of a
   pattern read to the ``rx_valid`` of its first returned word are written to
   ``CHn.RX_DELAY`` when they are measured. A later failure of the same
   training does not restore the old value.
3. Strobe. At the ratio of the CS, with every deskew code at 16. The sensor
   code seen last with ``temp_valid`` when this step starts (0 before any)
   becomes the alignment code of the training. Each read gives one pass or
   fail per DQ, and one read is made per code.

   * Coarse sweep. Reads at codes 0, s, 2s and so on, the last one at 255,
     with ``s = max(1, floor(taps_per_beat / 8))``. A pass of a DQ opens a
     window, which counts once the next read passes too. A window that does
     not count is forgotten at the next failing read. A counted window closes
     at its first failing read, and later reads do not change it. ``first_i``
     and ``last_i`` are the first and the last passing code of the counted
     window of DQ ``i``. The sweep ends after the read at 255 or after the
     read that closes the last open window.
   * Checks, in this order. NO_WINDOW when no DQ has a counted window or a
     pass at the last read, TRUNC_LOW when a counted window starts at code 0,
     TRUNC_HIGH when the read at code 255 passed on any DQ, and NO_WINDOW when
     any DQ has neither.
   * Early search. Reads at every code from ``min(first_i) - (s - 1)`` up to
     ``max(first_i) - 1``. ``early_i`` is the lowest code from
     ``first_i - (s - 1)`` to ``first_i - 1`` that passed on DQ ``i``, or
     ``first_i`` when none did. The search stops after the read that gives
     the last DQ its code.
   * Late search. Reads at every code from ``min(last_i) + 1`` up to
     ``min(max(last_i) + s - 1, 254)``. ``late_i`` is the last code of the
     unbroken run of passes of DQ ``i`` directly above ``last_i``, or
     ``last_i`` when the first read above it failed. The search stops after
     the read at which every DQ has failed once above its ``last_i``.
   * The common window runs from ``max(early_i)`` to ``min(late_i)``, and
     NO_WINDOW ends the training when it is empty. ``w = min(late_i -
     early_i)`` is the narrowest per-DQ window.

4. Deskew (design review DR-06 and TR-2).

   * The strobe S becomes the common centre,
     ``max(early_i) + floor((min(late_i) - max(early_i)) / 2)``, with no
     offset, because step 3 swept with every deskew code at 16 already. DQ
     ``i`` gets ``d_i = 16 + S - centre_i``, where
     ``centre_i = early_i + floor((late_i - early_i) / 2)``. DESKEW_RANGE
     ends the training when any ``d_i`` lies outside 0 to 31.
   * A confirming sweep then reads with the deskew codes ``d_i``, first with
     the strobe at ``S - t`` (early side) and then at ``S + t`` (late side),
     for ``t = t0, t0 + 1`` and on up to at most ``t0 + 6``, where
     ``t0 = max(0, floor(w / 2) - 2)``. Each ``t`` gets three reads in a row
     with the same codes. Moving the strobe shifts the eight samples as a
     common deskew offset would, but the codes of strongly skewed DQs are not
     clamped at 0 or 31.
   * For each DQ and side, a ``t`` passes when all three of its reads passed
     on that DQ and fails when all three failed. Any other ``t`` is passed
     over. The edge of the DQ on that side lies at the midpoint of its last
     passing ``t`` and the first failing ``t`` after it. A side ends after the
     ``t`` that gives the last DQ its edge. Three reads keep a read that
     passes by chance in the noisy zone outside the window from moving an
     edge.
   * DESKEW_RANGE ends the training when a side has read at ``t0 + 6`` and a
     DQ is still without its edge, or when ``S - t`` or ``S + t`` would lie
     outside 0 to 255.
   * With ``e_i`` and ``l_i`` the early and late edges of DQ ``i``, the DQ
     samples ``r_i = (e_i - l_i) / 2`` taps late (``4 * r_i`` is a whole
     number). Its deskew code becomes ``d_i + floor(r_i + 1/2)``, and
     DESKEW_RANGE ends the training when that lies outside 0 to 31.

5. Window (design review TR-6, TR-9 and TR-14). With the strobe S and the
   deskew codes of step 4, every DQ's own early and late edge is measured
   to a fraction of a tap from pass counts, and the common window is taken
   from them. The reads are the tracker's probe read (8 bytes, four data
   periods, compare shift 0), but with every DQ at its deskew code of step 4
   instead of a ladder, so each read samples the eight DQs at one strobe
   code. For every DQ the comparator counts the bytes whose bit matched the
   pattern, ``n_i`` from 0 to 8, as it does for a probe.

   * Zones. With ``w`` the narrowest per-DQ window of step 3, the early
     zone is the eight codes from ``Q_E = S - floor(w/2) - 4`` and the late
     zone the eight codes from ``Q_L = S + floor(w/2) - 3``. An edge lies
     about half a tap outside the last code that passed in step 3, so each
     zone is centred where the common edge is expected, with room for the
     noisy zone on both sides. Before any read, TRUNC_LOW ends the training
     when ``Q_E < 0`` and TRUNC_HIGH when ``Q_L + 7 > 255``, so neither zone
     reaches past an end of the tap range.
   * Reads. Every code of the early zone from ``Q_E`` upwards and then every
     code of the late zone from ``Q_L`` upwards is read twice in a row, 32
     reads in all. ``N_i(c)`` is the sum of the two counts of DQ ``i`` at
     code ``c`` (0 to 16), and ``T_i`` the sum of ``N_i`` over the zone (0
     to 128).
   * Range. Once both zones are read, DESKEW_RANGE ends the training when
     an edge lies outside its zone: on the early side a DQ with
     ``N_i(Q_E) = 16`` or ``N_i(Q_E + 7) = 0``, on the late side one with
     ``N_i(Q_L + 7) = 16`` or ``N_i(Q_L) = 0``.
   * Edges. The values below are in 1/256 tap and exact. DQ ``i`` has the
     early edge ``E_i = 256*Q_E + 1920 - 16*T_i`` and the late edge
     ``L_i = 256*Q_L - 128 + 16*T_i``. A sharp edge between two codes gives
     their midpoint, and each matching byte in the noisy zone moves the edge
     by 1/16 tap.
   * Common window. ``E = max(E_i)`` and ``L = min(L_i)``, and NO_WINDOW ends
     the training when ``L <= E``. The centre is ``C = (E + L) / 2``. The new
     strobe is ``S' = floor((C + 128) / 256)``, the fraction
     ``F0 = C - 256*S'`` (-128 to +127) and the width ``W0 = L - E``. The
     whole-code edges are ``floor((E + 128) / 256)`` and
     ``floor((L + 128) / 256)``.
   * References. A ladder probe at code Q reads DQ ``i`` at ``Q + i - 4``
     (see Probes under Drift tracker), so the flat reads hold its reading
     ``X`` for each of the two repeats, by the Probes formula with every
     rung in use. A code outside the zone counts as 8 matching bytes per
     read when it lies inside the eye (above the early zone, below the late
     zone) and as 0 when it lies outside. On the early side, with
     ``Q_a = floor(E / 256)`` held to ``Q_E`` to ``Q_E + 7``, ``U(Q)`` is the
     sum over the DQs of ``N_i(Q + i - 4)``, and the reference is the mean of
     the four readings at ``Q_a`` and ``Q_a + 1`` less the edge:
     ``K_E = 128*(2*Q_a + 1) + 896 - 8*(U(Q_a) + U(Q_a + 1)) - E``. On the
     late side, with ``Q_a = floor(L / 256)`` held to ``Q_L`` to
     ``Q_L + 7``, ``K_L = 128*(2*Q_a + 1) - 1152 + 8*(U(Q_a) + U(Q_a + 1)) -
     L``. Both are held to -2048 to +2047 (-8 to +8 taps less 1/256). A
     reference is thus the average ladder reading that the probes will give
     at the trained centre, against the common window, and it leaves the
     centre to the common window.

6. Results. The tracker of the CS is loaded with the strobe ``S'``, the
   deskew codes of step 4, the alignment code of step 3, the fraction
   ``F0``, the width ``W0`` and the references ``K_E`` and ``K_L``, marked as
   measured. ``STROBE.VALID`` becomes 1. ``TR_CK`` and ``TR_STATUS`` are
   updated, and ``TR_EYE`` takes the common window of step 3
   (``max(early_i)``, ``min(late_i)`` and its centre S). The stored set of
   the CS at the ratio latched at the start takes STROBE = ``S'``, the
   deskew codes, EARLY and LATE = the whole-code edges of step 5,
   KREF_E = ``K_E``, KREF_L = ``K_L``, FRAC = ``F0``, WIDTH = ``W0``,
   REF_OK = 1, VALID = 1, ALIGN = the alignment code of step 3 and DRIFT =
   the drift term R of the CS after this training. A training that replaces
   VALID live codes of the same ratio adds the strobe change (``S'`` - old
   S) into R.

Read budget
~~~~~~~~~~~

A full training of one device at clk/2 takes at most 40,000 cycles from the
``TRAIN`` write to ``TR_STATUS.DONE``, at every tap size from 28 to 52 ps and
every latency from 3 to 16 in both modes. The slowest read is at fixed
latency 16 (or variable latency 16 with a refresh collision), so the budget
is counted there. At 166 MHz a beat spans 57 to 108 taps over that range, so
the coarse step of step 3 is 7 to 13 codes. The reads per step are at most:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Step
     - Reads
     - Bound
   * - 1, taps per CK
     - 94
     - with ``L`` the late edge of the intended beat and one stray window:
       ``L/8 + 2`` reads at step 8, ``(267 - L)/4 + 1`` at step 4 up to code
       255 at deskew 0, the previous beat over ``taps_per_beat/4 + 3`` reads,
       binary searches of 3, 3 and 2 reads, and 5 for the stray window. The
       shift +1 window is open at code 255 only when ``L + taps_per_beat >
       262``, which gives the maximum, ``53 + 3 * taps_per_beat / 8``, at 108
       taps per beat
   * - 3, strobe
     - 125
     - coarse ``floor(255/s) + 2``, each search ``D + s - 1`` with ``D`` the
       spread of ``first_i`` (or ``last_i``), at most 32 codes rounded up to
       a multiple of s while the deskew codes stay in range
   * - 4, confirming sweep
     - 42
     - two sides of 7 offsets of 3 reads
   * - 5, window
     - 32
     - two zones of 8 codes of 2 reads, 8 bytes each

That is at most 261 reads of 16 bytes and 32 of 8 bytes. At fixed latency 16
and clk/2 a read holds CS# low for ``(CA + 2*16 + D) * 2`` cycles, with
``CA = 3`` and ``D`` = 8 data periods for 16 bytes or 4 for 8 bytes, so 86 or
78 cycles. The next read starts ``max(HMIN, 1) + R + 10`` cycles later, with
R the receive delay of step 2 and 10 cycles for the compare and the issue of
the next read. With ``HMIN = 2`` a 16-byte read thus takes ``98 + R`` cycles
and an 8-byte read ``90 + R``. For the device model (R from 4 to 10) that is
at most 108 and 100 cycles, and the training takes at most ``261 * 108 + 32
* 100 = 31,388`` cycles. At the largest receive delay of 31 cycles it takes
``261 * 129 + 32 * 121 = 37,541`` cycles. The request, the reductions
between steps and the final load add fewer than 200 cycles.

Outcome
~~~~~~~

On success ``TR_STATUS.DONE`` and ``ERR.TRAIN_DONE[c]`` are set. On a failure
the live codes, the tracker's estimate and the stored set keep their
previous values, and ``TR_STATUS.FAIL``, ``TR_STATUS.REASON`` and
``ERR.TRAIN_FAIL[c]`` are set. The tracker keeps moving S of a tracked CS
while it trains, and a failed training leaves S where the tracker moved it.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Reason
     - Name
     - Cause
   * - 0
     - none
     - success
   * - 1
     - NO_WINDOW
     - no DQ passes anywhere in the strobe sweep, or the common window of
       step 3 or step 5 is empty
   * - 2
     - TRUNC_LOW
     - a DQ window touches code 0, or the early zone of step 5 would start
       below code 0
   * - 3
     - TRUNC_HIGH
     - a DQ window touches code 255, or the late zone of step 5 would end
       above code 255
   * - 4
     - NO_CK
     - taps per CK not found in step 1
   * - 5
     - DESKEW_RANGE
     - a deskew code outside 0 to 31, in the confirming sweep of step 4 a
       strobe outside 0 to 255 or a DQ without an edge on one side, or in
       step 5 a DQ edge outside its zone
   * - 6
     - TIMEOUT
     - an RWDS timeout in any read of the training
   * - 7
     - NOT_READY
     - the CS was disabled when the request was taken

Short verify
------------

A short verify checks codes that were loaded without a training, after a ratio
switch, a wake or an enable. It measures both edges with ladder probes (the
tracker's probe, described under Drift tracker) and moves the tracker's centre
estimate onto the measured centre before traffic, in at most 9 pattern reads
per device, each of 8 bytes. What the verify measures goes into the position of
the estimate, never into the drift rate V. It is counted once, because the
wake has already applied the predicted offset and the whole taps of F that
the rate carried through the sleep, so the verify adds only the shift that
neither of them saw.

Rounds
~~~~~~

1. Up to four rounds, each an early and then a late probe. A probe takes the
   current probe code of its side (see Probes under Drift tracker) when it is
   issued, and the late probe is issued after the early one has its result.
2. Each probe gives its error against the tracker's estimate at its result,
   ``e = X/8 - K - E`` for an early probe and ``e = X/8 - K - L`` for a late
   one, with K the reference of the side.
   A saturated probe gives its error by the same rule, so it pulls the
   estimate as far as its ladder reaches towards the edge.
3. The displacement of the round is ``d = (e_E + e_L) / 2``, rounded to the
   nearest 1/256 tap (a half rounds up). A round whose d is not 0 sends d to
   the tracker as a shift load. The tracker adds d to F and then applies the
   estimate at once, as at a wake (see Drift tracker), and the taps that S
   takes from F count into the drift term R. V, W and the references are
   unchanged.
4. The rounds end after a round in which neither probe is saturated and
   ``|d| < 1`` tap. Both edges then lie within a tap of where the probes were
   placed, well inside the ladders, where a reading is most accurate, and a
   further round would only measure the reading noise again. The d of that
   last round is applied in full like any other, so the live strobe ends at
   the rounding of the centre that round measured.
5. A read at the live codes (the centre), which must pass on every DQ.

The probes of a round are picked 24 cycles or more after the shift load of
the round before, so the tracker must show a shift load in its probe codes
and edge estimates within 24 cycles of the load leaving the verify.

The verify fails when the fourth round still has a saturated probe or
``|d| >= 1``, when any read times out or is cut, when the centre read fails,
or when the measured eye ``W + e_L - e_E`` of the last round is below 8 taps.
A passed verify sets ``TR_STATUS.VERIFIED``. A failed verify runs a full
training of the CS and sets ``TR_STATUS.RETRAINED``. Each update of
``TR_STATUS`` clears the other of these two bits. A verify whose retraining
also fails sets ``ERR.TRAIN_FAIL[c]`` like any failed training, clears the
live VALID of the CS (its traffic then gets SLVERR) and the VALID of the
stored set that had been loaded, and sets ``ERR.WAKE_ERR[c]``. At a wake no
set is loaded, and the stored sets keep their VALID.

The verify hands each shift load to the training's load step as below.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Signal
     - Width
     - Meaning
   * - ``vf_shift``
     - 1
     - one-cycle request for a shift load of the CS being verified
   * - ``vf_move``
     - ``EDGE_FX_W``
     - d of the round, signed taps with 8 fraction bits, held from the
       request until the next request or the next verify

Codes without references
~~~~~~~~~~~~~~~~~~~~~~~~

The verify needs both edge references of the CS, because its errors are taken
against them. Codes that carry none (a stored set with ``REF_OK`` = 0, or
codes written by firmware) get a window measurement instead of the rounds:
the closing window step of training (step 5), run at the live strobe and
deskew codes of the CS. Its result is loaded into the tracker as a training's
result is, so S takes the rounding of the measured centre, F its fraction, W
the measured width and both references are taken. The strobe move of that
load counts into the drift term R, as a verify's move does, and V is kept.
An acquisition starts and the CS is TRACKED.

The measurement runs in place of the verify wherever a verify would run
(a wake, a ratio switch after its set load, and a commit that enables a CS),
and also after a firmware write of the live codes (see Loads and writes under
Drift tracker). Its zones are placed from the eye width W, so codes whose W
is 0 are not measured. They are kept as they are and untracked, and the job
ends without a result. Probes and the allowance play no part in it. Its early zone
starts at ``TRK_CODES.EARLY - 4`` and its late zone at ``TRK_CODES.LATE -
3``, so each reaches a tap further out than in. The live deskew codes are
taken as the first read starts, and ALIGN of the load is the sensor code at
that point, because the predicted offset up to then is already in S. An edge
that has moved 3 taps or more past its estimate ends in ``DESKEW_RANGE``, and
an ``EARLY`` below 4 or a ``LATE`` above 251 ends in ``TRUNC_LOW`` or
``TRUNC_HIGH`` before any read. No stored set is written, and ``TR_CK`` and
``TR_EYE`` keep the last training's values.

The measurement takes at most ``32 * T_pat + 64`` cycles from its start to
the load (see Entry under Power management for ``T_pat``): 3,936 cycles at
clk/2 and latency 6, and 5,216 at fixed latency 16. The re-lock budget below
covers codes with references. A wake of codes without them is not covered by
it, and with a 72-cycle apply takes up to 5,288 cycles at fixed latency 16. A passed
measurement reports like a passed verify (``TR_STATUS.VERIFIED``). A failed
one (``NO_WINDOW``, ``DESKEW_RANGE`` or a read that timed out or was cut)
is followed by a full training, as a failed verify is, except after a
firmware write (see there).

A measurement is never formed from readings spread over time. Drift cannot be
told from a reference error once time has passed, so a reference taken from
several probes with the loop frozen would keep the drift seen meanwhile.

Re-lock time
~~~~~~~~~~~~

The longest verify has four rounds and the centre read, 9 pattern reads. Each
read takes at most ``T_pat`` (see Entry under Power management), and each
round adds at most 40 cycles for its error, displacement, shift load and the
wait for the tracker, so a verify takes at most ``9 * T_pat + 160`` cycles.

At clk/2 and fixed latency 16 (``CA`` = 3, ``K`` = 2, ``HMIN`` up to 15),
``T_pat`` is 161 cycles and a verify at most 1,609 cycles. With the apply of
the pending offset before it (at most 72 cycles) a device is verified within
1,681 cycles, and the second device on the channel within 3,362 cycles of the
end of the wake time, under the 4,000-cycle re-lock budget. A verify that
fails is followed by a full training and is not covered by this budget.

Stored training sets and ratio switching
----------------------------------------

Eight stored sets hold codes per CS and CK ratio, at index ``2*cs + ratio``
(ratio 0 for clk/2, 1 for clk/4). Each holds the strobe and deskew codes, the
early and late edges as whole codes, VALID, ALIGN (the sensor code at which
the codes were aligned), DRIFT, and the tracker's view of the eye: the
references KREF_E and KREF_L with REF_OK, the fraction FRAC (centre
estimate minus strobe) and the width WIDTH. Firmware can read and write them
to save and restore a training.

The hardware writes a set at two points:

* A successful training writes the set of its ratio as step 6 of Training
  describes, with the references, fraction and width it measured and
  REF_OK = 1.
* A write-back (step 1 of a ratio switch) stores the live strobe, deskew
  codes and ``TRK_CODES.EARLY`` and ``LATE`` of the CS, its references held
  to -2048 to +2047 (1/256 tap), REF_OK = 1 only when both references are
  taken, its fraction (the centre estimate minus S, held to -256 to +255 in 1/256 tap)
  and its width W.

A set load gives the tracker the set's strobe (moved as step 2 below
describes), deskew codes, ALIGN, FRAC, WIDTH, KREF_E, KREF_L and REF_OK as
they are. The load rounds nothing, so a switch away and back restores the
centre estimate with its fraction. A set with ``REF_OK`` = 0 is loaded as it
is, and the window measurement then runs at its codes before the CS takes
traffic (see Codes without references).

Each CS keeps a signed drift term R in taps. Since reset it sums every
live-strobe move made by the tracker's loop, every displacement found by
a short verify, and the strobe change of every training that replaced VALID
codes of the same ratio. A training run by a ratio switch leaves R as it is,
because its codes belong to another ratio, and switching back then restores
the old strobe. Moves from predicted offsets are not counted. When the hardware writes
a set, at a training or at the write-back of a switch, DRIFT takes the current
R.

A commit whose CS is enabled afterwards and whose ``CFG.CK_DIV`` differs from
the active one switches the ratio when the live codes are VALID and TRACKED
or the stored set of the new ratio is VALID. This covers a ratio change of an
enabled CS and an enable that also changes the ratio. Codes written by
firmware are taken as they are, so a ratio change of a CS with firmware codes
and no VALID set at the new ratio is a plain commit, and firmware trains the
CS through ``TRAIN`` when it wants trained codes. A set that firmware has
restored is used by the next switch onto its ratio. After the drain and the apply,
while the channel is still held, the switch runs these steps:

1. The whole pending predicted offset of the CS is applied. A reference
   request of the tracker that is still out is answered first, so the offset
   is complete. Live codes that are VALID and the tracker's view of the eye
   are then written back into the set of the old ratio as described above,
   with ALIGN = the current sensor code, DRIFT = R and VALID = 1. Live codes
   that are not VALID leave that set as it is, so a set restored by firmware
   survives the switch away from its ratio.
2. If the set of the new ratio is VALID, its codes are loaded. The live strobe
   becomes ``STROBE + (R - DRIFT)`` clamped to 0 to 255, the deskew codes,
   fraction, width and references come from the set, and the alignment code
   of the CS becomes the set's ALIGN. The tracker then asks the
   predictor for the reference prediction of ALIGN, and the predicted change
   since ALIGN becomes a pending offset, which is applied at once. A short
   verify follows.
3. If that set is not VALID, or the verify fails, a full training runs at the
   new ratio. If that training fails too, the live VALID of the CS is cleared,
   because codes of the old ratio do not hold at the new one, and traffic to
   the CS gets SLVERR until a training succeeds.

``TR_STATUS.VERIFIED`` or ``TR_STATUS.RETRAINED`` tells which path was taken.
A switch to a set that is not VALID runs a plain training, which leaves both
bits at 0 and sets neither ``ERR.VERIFY_FAIL[c]`` nor ``ERR.WAKE_ERR[c]``.
When firmware writes the live codes without VALID during the set load, the
switch has nothing to verify and ends without a result. It leaves
``TR_STATUS``, ``TR_CK``, ``TR_EYE`` and the training and verify bits of
``ERR`` as they were. A wake of a CS without VALID codes ends the same way.
The commit ends, and ``COMMIT.CS[c]`` reads 0, only after the switch. Switching
back and forth with both sets VALID never retrains unless a verify fails.

A write of a set by firmware and a write by the hardware to the same set in
the same cycle leave the hardware's values.

R restarts at 0 after a reset, and nothing adjusts a restored DRIFT. Firmware
that saves sets and restores them after a reset therefore writes
``DRIFT = saved DRIFT - saved R``, using the ``TRK_OFFSET.DRIFT`` it read
together with the sets.

Drift tracker
-------------

Each CS keeps an estimate of where its eye is and how fast it moves. The
estimate is made of these parts, all in taps:

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Part
     - Format
     - Meaning
   * - S
     - 0 to 255, whole codes
     - live strobe
   * - Pend
     - signed, 8 fraction bits
     - pending predicted offset ``P - REF`` (see Predicted offsets)
   * - F
     - signed 30 bits, 20 fraction bits, held to its range
     - loop offset, the estimated movement that S and REF have not taken
   * - V
     - signed, 2^-20 tap per cycle, -1024 to +1024
     - drift rate
   * - W
     - 0 to 255, 8 fraction bits
     - eye width
   * - K_E, K_L
     - signed, 8 fraction bits, each with a taken flag
     - edge references (see Loop)

The eye centre estimate is ``C = S + Pend + F``, kept at full precision, so
no part of a predicted offset is lost to a rounding. The edge estimates are
``E = C - W/2`` and ``L = C + W/2``, formed with F cut to 8 fraction bits
(rounded towards minus infinity) and ``W/2`` to whole 1/256 taps.
``TRK_CODES.EARLY`` and ``TRK_CODES.LATE`` read E and L rounded to the nearest
code (a half rounds up) and held to 0 to 255.

Every cycle in which the CS is VALID and TRACKED, asleep or awake, V is added
to F, so the rate carries the estimate between probes and through sleep.

Drift is bounded by physics while a sleep may last seconds, so the offset the
rate carries during a sleep is capped. While the power manager closes the
channel for a sleep cycle or blocks the CS (its entry op, the sleep and the
wake time), seen by the tracker one cycle late, the tracker sums the
magnitude of what V adds to F. After the
cycle in which that sum reaches ``TRK_LIMIT.SLEEP_CAP`` whole taps, V is no
longer added until the block ends, so the sum passes the cap by less than one
cycle's V. The sum starts again at 0 with the next block. The few cycles from
the end of the wake time to the wake's apply are not capped. With SLEEP_CAP = 0
the rate carries at most one cycle's V through a sleep. The wake's verify finds what the cap leaves out. An
uncapped rate would carry the estimate of a long sleep out of the verify's
reach, or across the whole tap range, and turn the re-lock into a full
training.

The tracker reports these values of each CS to the registers:

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Output
     - Register
     - Value
   * - ``dt_offset``
     - ``TRK_EST.OFFSET``
     - ``C - S = Pend + F`` in 1/256 tap (F cut as for E), held to -32768
       to +32767
   * - ``dt_acq``
     - ``TRK_EST.ACQ``
     - the CS is acquiring (see Acquisition)
   * - ``dt_frac``
     - set FRAC at a write-back
     - ``C - S`` as for ``dt_offset``, held to -256 to +255
   * - ``dt_width``
     - set WIDTH at a write-back
     - W
   * - ``dt_kref_e``, ``dt_kref_l``, ``dt_kref_ok``
     - ``TRK_REF``, set KREF_E, KREF_L and REF_OK
     - K_E, K_L and their taken flags

A set written back after the whole pending offset has been applied stores
``FRAC = C - S`` with ALIGN at the current sensor code, so loading it again
gives the same C plus the predicted change since the write-back.

Loads and writes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Effect
   * - training result or set load
     - S from ``tr_ld_strobe``, ``F = tr_ld_frac``, ``W = tr_ld_width``. With
       ``tr_ld_kref_ok`` = 1 both references are taken from
       ``tr_ld_kref_e`` and ``tr_ld_kref_l``, with 0 neither is taken and
       the training engine measures the window before the CS takes traffic
       (see Codes without references under Short verify). R gains
       ``tr_ld_drift_add``. V is kept. An acquisition starts. TRACKED is
       set.
   * - verify move (``tr_ld_shift``)
     - ``F = F + tr_ld_move``, then the estimate is applied at once as at a
       wake (see Moves of the live strobe). Strobe, fraction, width,
       references and ``tr_ld_drift_add`` are ignored, because the apply
       counts the move into R. V is kept and no acquisition starts.
   * - wake (``pm_apply``)
     - the estimate is applied at once
   * - firmware write of the live codes
     - S from the write, ``F = 0``, ``V = 0``, neither reference taken, and
       TRACKED cleared. An acquisition starts and waits, with
       ``TRK_EST.ACQ`` at 1, until a training, set load or window
       measurement makes the CS tracked again and starts a new one (see
       Acquisition). A write that leaves VALID = 1 on an enabled CS queues a
       window measurement of the CS in the training engine (see below)
   * - reset
     - every part 0, neither reference taken, no acquisition

V is a property of the device and its board. It is kept through a training,
a set load, a wake, a verify move and a ratio switch, and only a reset or a
firmware write of the codes clears it. Tracking runs for a CS while it is
enabled, VALID, TRACKED and awake, with both references taken,
``TRK_CFG.EN`` = 1 and ``TRK_CFG.PERIOD`` other than 0.

The window measurement queued by a firmware write is taken like a queued
training: between bursts, after the trainings queued before it, and not
while the CS sleeps or a sleep cycle holds the channel. Traffic picked
before it starts uses the written codes. A passed measurement is loaded as
under Codes without references (Short verify), so the CS becomes TRACKED
with both references. A failed one leaves the written codes as they are and
untracked, and is reported as a failed training (``TR_STATUS.FAIL`` with the
window's REASON, ``ERR.TRAIN_FAIL[c]`` and the interrupt), with no
retraining, because firmware chose those codes.

The measurement places its zones on ``TRK_CODES.EARLY`` and ``LATE``, so it
needs the eye width W that the tracker keeps through a firmware write. A
write queues a measurement only when the CS is enabled and its W is not 0.
After a reset W is 0, so codes written then, or written to a disabled CS,
are taken as they are and stay untracked until a training or a set load.
``TRK_CODES`` and ``TRK_EST`` show a firmware write of the live codes to
every read whose first access cycle comes 5 or more cycles after the
write's access cycle. The edge estimates are rebuilt through a pipeline, so
a read issued right after the write can still show the edges of the old
codes.

A measurement whose CS gets new codes from firmware while it runs still
finishes its reads, which hold the channel as the rest of the measurement
does. It is then dropped without a load or a report, and the measurement
queued by the new write, if any, follows. A measurement whose codes were
trained or loaded with references before it starts ends without a report.

Moves of the live strobe
~~~~~~~~~~~~~~~~~~~~~~~~

S follows the rounding of C, one tap per update, and only while every CS# of
the channel is high. While the rate window of an acquisition is open, S
follows ``C + D`` instead, with the lead D described under Acquisition, and D
is 0 at every other time. An update is a cycle with a burst boundary of the
channel (the first cycle in which every CS# is high again after a burst), a
probe result of the channel that is not a reading of this CS, or the end of
the loop's work on a reading of this CS while the channel has an idle slot.
In the cycle of an update, with ``X = Pend + F`` (F cut as for E) formed from
the parts of that cycle, at most one of these is made, and S shows it from
the next cycle:

* ``X + D >= 1/2`` and S below 255: S moves one tap up. When ``Pend >= 1/2``
  the tap comes from Pend (REF gains one tap and R is unchanged), otherwise from
  F (F loses one tap and R gains one).
* ``X + D < -1/2`` and S above 0: S moves one tap down. When ``Pend < -1/2``
  the tap comes from Pend (REF loses one tap), otherwise from F (F gains one tap
  and R loses one).
* Otherwise, when ``Pend >= 1/2`` and ``F < -1/2``, a tap passes from Pend to
  F: REF gains one tap, F gains one tap and R loses one. When
  ``Pend < -1/2`` and ``F >= 1/2``, REF loses one tap, F loses one tap and R
  gains one. S and C do not change. This keeps predicted taps out of R when
  the prediction and the loop move the eye in opposite directions.

An update is not saved for later. When a load, a firmware write, an apply or
a loop change of F in the same cycle blocks the move, the next update makes
it.

Applying the estimate at once, at a wake or after a verify move, takes the
rounding of C into S in one step, without the lead. With Pend and X as above,
captured when no reference request of the CS is out:

* ``p = floor(Pend + 1/2)`` taps go from Pend into S, and REF gains p taps;
* ``m = floor(X + 1/2) - p`` taps go from F into S, F loses them and R gains
  them (m is 0 unless the CS is VALID and TRACKED).

S takes ``S + p`` held to 0 to 255 first and then adds m held to 0 to 255.
Only the part of m that S took leaves F and counts into R. The rate has
carried F through a sleep, so the drift the probes did not see is counted
once, in F.

Probes
~~~~~~

A probe is a pattern read of 8 bytes (four data periods, template 4, device
word 0, compare shift 0) with the strobe at one edge estimate and the eight
DQs spread over a ladder of deskew offsets around it. DQ ``i`` is read with
deskew ``D_i + 4 - i``, where ``D_i`` is its live deskew code, so it samples
where a strobe of ``Q + i - 4`` would sample with the live deskew. Q is the
probe code of the side, taken when the probe is picked. Q is ``E + K`` for
an early probe and ``L + K`` for a late one, with K the reference of the
side, rounded to the nearest code (a half rounds up) and held to 0 to 255, so
the ladder stays centred on where the probes see the edge. Probes run only
with both references taken (see Loop). A rung whose deskew code would leave 0 to 31 is
left out: that DQ is read with ``D_i`` and its count is not used. The ladder
codes go with the probe only. The live codes of the CS never take them, and
the next op of the channel does not start until the probe's last word has
returned.

For every DQ the comparator counts the bytes of the probe whose bit matches
the pattern, ``n_i`` from 0 to 8. The reading of the probe, in eighths of a
tap, is

* early probe: ``X = 8*Q + 28 - sum(n_i) - 8*m_hi``
* late probe: ``X = 8*Q - 36 + sum(n_i) + 8*m_lo``

where the sum runs over the rungs in use, ``m_hi`` is the number of rungs left
out with ``i >= 4`` and ``m_lo`` the number left out with ``i < 4``. With all
rungs in use and a sharp edge, X is the edge position. A probe whose reading
uses no rung in the noisy part of the ladder (every rung in use passed all 8
bytes, or none passed any) is saturated: the edge lies outside the ladder.
Bytes 0 and 7 of a ladder wholly outside the eye sample a latency beat or a
beat past the burst, whose random bytes may match, so such a probe need not be
saturated.
A probe that is cut at the CS# limit or times out gives no reading.

Early and late probes alternate per CS, one every ``PERIOD`` cycles, or
every ``PERIOD >> ACQ_SHIFT`` cycles (at least 1) while the CS acquires. The
due times lie on a free-running grid, so a late probe does not push the next
one back. The grid restarts at the short period when an acquisition starts,
and returns to ``PERIOD`` when it ends.

A due probe is picked in an idle slot, in which the queue is empty and no
burst, training, verify or maintenance op runs. A probe that has waited
its starvation time from its due point without an idle slot is picked at the
next burst boundary instead, and ``TRK_STARVED`` counts it. The starvation
time is ``TRK_LIMIT.ACQ_STARVE`` in a cycle in which the CS acquires and
``TRK_STARVE.STARVE`` otherwise. So only two kinds of probe take a burst
boundary: a probe of an acquiring CS that has waited ACQ_STARVE cycles, and
a probe of any other CS that has waited STARVE cycles. Until an acquisition has learned the
rate nothing carries the estimate between its readings, so its probes cannot
wait long for idle slots. Outside an acquisition the rate carries the
estimate through long waits, and probes leave traffic alone. A picked probe
keeps its place until the channel's probe allowance covers its bound (see
Probe allowance under Drift tracker). That wait is not counted as starvation.
Once the allowance is there, the probe runs at the next burst boundary,
whether the slot is idle or not: traffic is held from the point the running
burst can take no further chained piece, and the channel takes the probe once
the sequencer is idle, so a probe never waits behind a burst after it has been
taken. A picked probe that has not been taken is withdrawn when a sleep entry
begins (see Entry), when the power manager starts to hold its CS, or when its
CS stops tracking (design review DR-54). Its CS then waits for its next due
point. The result of a probe is dropped when the
codes of its CS were loaded or written after it was picked.

Loop
~~~~

A reading of a side whose reference is taken gives an error, in taps with 8
fraction bits, held to -512 to +512 taps (less one unit):

* ``e = X/8 - K_E - E`` for an early probe, ``e = X/8 - K_L - L`` for a late
  one,

where E and L are the estimates at the result. Per-DQ residuals after
training appear in X and in K alike, so they cancel. Training measures the
references against the common window it centres on, so they carry no error of
that centre.

A CS whose two references are not both taken gets no due probes. Its
references come from a training, a set that holds them, or a window
measurement (see Codes without references under Short verify).

Outside an acquisition, the error updates the state, every shift being
arithmetic and rounding towards minus infinity:

* ``F = F + (e << 12) >> POS_SHIFT``, in F's units of 2^-20 tap;
* ``V = V + (e << 12) >> RATE_SHIFT``, in units of 2^-20 tap per cycle
  (values of RATE_SHIFT below 12 act as 12), then held to -1024 to +1024;
* ``W = W - e >> WIDTH_SHIFT`` for an early probe and
  ``W = W + e >> WIDTH_SHIFT`` for a late one, held to the range of its
  register, 0 to 255 255/256 taps.

The gains are per reading, so they are set for the probe period in use: one
reading every PERIOD cycles, alternating sides. With the reset values the
position takes half of each error and the rate ``e * 2^-15`` tap per cycle.

A saturated reading updates the state like any other. A probe without a
reading, or a saturated one, counts in ``TRK_FAILS``, and a probe of a ladder
wholly outside the eye that reads random matches of bytes 0 and 7 does not. When the whole taps of
W fall below ``TRK_CFG.MIN_EYE`` after an update, ``ERR.TRK_ERR[c]`` is set.
A training of the CS is requested at the update at which the whole taps of W
come to lie below ``MIN_EYE`` while ``TRK_CFG.AUTO_RETRAIN`` is 1, and not at
later updates while they stay below.

A load or firmware write of the CS also drops a reading that is still being
worked in, unless the reading has already made its F step. A reading that
has made it finishes after a verify move, with its W and V steps, its place
in the run and any acquisition it starts, because F keeps the step. A
training or set load or a firmware write replaces what the rest of the
reading would change, so it is dropped there.

A persistent error starts an acquisition. The test reads both sides
together, because after a reversal, or while W has not yet taken a
difference between the references, the two sides' errors can differ by half
a tap. Each CS keeps the error of its latest loop-updating reading of each
side, saturated readings included, since its last training, set load,
measurement or firmware write. A verify move, a wake and the start of an
acquisition keep them. A reading's run value
is ``m = (e + e_other) >> 1`` (rounding towards minus infinity), with
``e_other`` the latest error of the other side, or ``m = e`` while the other
side has none. Outside an acquisition, a reading with ``|m| > THRESH``
(THRESH in taps with 4 fraction bits) of the same sign as the run so far
extends the run, one of the other sign starts a new run of 1, and one with
``|m| <= THRESH`` ends the run. When the run reaches ``TRK_ACQ.RUN``
readings, the reading's own update is made, the run ends and an acquisition
starts. A run that is already longer, because RUN was lowered during it,
starts one at its next reading over THRESH. RUN = 0 disables this. Every
load starts an acquisition, so both sides have an error by the time it ends,
and m then always spans a reading of each side. A single reading never
starts an acquisition, because a reading just after a drift step is a tap
off by nature.

An acquisition started this way whose m has the sign opposite to V (V not 0,
after the reading's own V step) sets V to 0 as it starts. The drift has then reversed, or V was far too
large, and the old rate would carry the estimate the wrong way while the
window learns the new one. The window's sum then gives the whole new rate.
An acquisition started any other way keeps V.

Acquisition
~~~~~~~~~~~

An acquisition learns the drift rate over a window long enough to hold
several of the drift's whole-tap steps, while the position follows each step.
It starts at a training result or set load, at a firmware write of the live
codes, and on a persistent error (see Loop). A start while acquiring begins
the acquisition again.

While the CS acquires:

* probes come every ``PERIOD >> ACQ_SHIFT`` cycles on a grid restarted at the
  start;
* each reading with a taken reference updates ``F = F + (e << 12) >>
  TRK_ACQ.POS_SHIFT`` and W as in the loop, and leaves V as it is;
* the readings that update the loop are counted, and the one that brings the
  count to ``SETTLE`` opens the rate window after its update (with
  SETTLE = 0 the window opens at the start);
* while the window is open, the F step of every reading, ``(e << 12) >>
  TRK_ACQ.POS_SHIFT``, is added to a sum A (signed 32 bits, held to its
  range);
* once A has reached a whole tap in the window (``A >= 1`` tap or
  ``A < -1`` tap after a reading's add), S leads C by ``D = 3/16`` tap in the
  sign of A (see Moves of the live strobe). D keeps its sign while ``|A|`` is
  below a tap again, takes the other sign when A passes a tap the other way,
  and returns to 0 when the window closes or an acquisition starts;
* once the window has counted ``2^LEN`` cycles, ``V = V + A >> LEN``
  (arithmetic, rounding towards minus infinity), held to -1024 to +1024. The
  acquisition ends, and the probes return to PERIOD.

A reading is worked in by the state at its result: one that arrives while
the CS acquires takes the acquisition's rules even if the window ends while
it is worked in. Its F step then goes into A only if it is made while the
window is open, and the window opens once per acquisition, so such a reading
never opens it again.

The window counts the cycles in which the CS is VALID and TRACKED, asleep or
awake, including those in which the sleep cap holds V back. An acquisition started by a firmware
write therefore does not end by itself: it holds ``TRK_EST.ACQ`` at 1 until
the next training, set load or window measurement, which starts the
acquisition that learns the rate. This holds for every SETTLE, including 0.

A is the movement of the eye over the window that V did not carry, so the
shift by LEN turns it into taps per cycle without a divide. The steps the
position followed are averaged over the whole window, and a single step does
not move the rate. The rate's error after a window is at most about one step over
``2^LEN`` cycles, and the loop's rate gain works off the rest.

Until the window ends, the drift that A shows is carried by nothing, and C
waits at the latest reading while the eye steps on. The lead moves S 3/16
tap towards the eye's next step, which shortens what a step that no reading
has seen yet puts between S and the eye. C, the errors, A and the probe codes
do not take the lead.

Reset values and their reasoning
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Field
     - Reset
     - Reason
   * - ``TRK_LOOP.POS_SHIFT``
     - 1
     - position gain 1/2 per reading at PERIOD 3000
   * - ``TRK_LOOP.RATE_SHIFT``
     - 15
     - rate gain ``2^-15`` tap per cycle per tap of error, about 0.09 of the
       error per reading at PERIOD 3000
   * - ``TRK_LOOP.WIDTH_SHIFT``
     - 4
     - W takes 1/16 of each error
   * - ``TRK_STARVE.ACQ_SHIFT``
     - 1
     - acquisition probes due every 1,500 cycles, which the allowance
       spaces about 2,660 cycles apart
   * - ``TRK_ACQ.LEN``
     - 14
     - rate window of 16,384 cycles, more than three steps at one tap per
       5,000 cycles
   * - ``TRK_ACQ.POS_SHIFT``
     - 0
     - position gain 1 per reading while acquiring
   * - ``TRK_ACQ.THRESH``
     - 12
     - 0.75 tap
   * - ``TRK_ACQ.RUN``
     - 1
     - one mean over THRESH, which already spans a reading of each side
   * - ``TRK_ACQ.SETTLE``
     - 2
     - the window opens after two readings
   * - ``TRK_LIMIT.ACQ_STARVE``
     - 256
     - an acquiring CS waits no longer for an idle slot than ``STARVE``
       at its reset value
   * - ``TRK_LIMIT.SLEEP_CAP``
     - 3
     - the residual after a long sleep stays within one verify round

The values come from the loop model, ``dv/model/loop_model.py``. It follows
one channel from a training through its drift, one event at a time (a
reading, a drift step, a sensor step, a prediction or the end of a rate
window), and works every reading with the tracker's integer arithmetic. C and
F are kept in 2^-20 tap, V in 2^-20 tap per cycle, and errors, W and the
references in 1/256 tap. Every gain is an arithmetic shift, and the run,
SETTLE and LEN rules and the lead are those of Loop and Acquisition. Between
events V runs into C, and S moves one tap per burst boundary (taken as 100
cycles apart) towards the rounding of C plus the lead.

The eye and its errors are modelled as follows:

* drift of one tap per 5,000 cycles in whole-tap steps from a random phase,
  in either direction;
* sensor steps of 0.2 to 0.6 tap every 3,000 to 8,000 cycles, which the
  predictor follows 16 to 516 cycles later with an error of up to 0.05 tap;
* readings with a Gaussian error of 0.3 tap, cut to eighths and held to the
  ladder's reach of 4.5 taps below and 3.5 taps above the probe code;
* a training centre error of up to 0.25 tap, which the references keep, a
  common reference error of up to 0.1 tap, and a difference of up to half a
  tap between the two sides' references.

A due probe finds an idle slot within 200 cycles. It is taken once the
allowance covers its bound, 0 to 60 cycles later, and the channel runs one
probe at a time. The allowance is full at the start and gains 77/4096 of a
cycle per cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 20 18

   * - Configuration
     - PERIOD
     - RATE_SHIFT
     - Probe channel time
     - Bound and cap
   * - one device per channel, clk/2
     - 3000
     - 15
     - 50 cycles
     - 79 cycles
   * - two devices per channel, clk/2
     - 6000
     - 16
     - 50 cycles
     - 79 cycles
   * - one device per channel, clk/4
     - 6000
     - 16
     - 100 cycles
     - 121 cycles
   * - two devices per channel, clk/4
     - 12000
     - 17
     - 100 cycles
     - 121 cycles

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Case
     - Drift
     - Probes
   * - starts
     - from 3,000, 25,000 or 40,000 cycles after the training, for
       100,000 cycles
     - idle slot within 200 cycles
   * - waits
     - the same three starts
     - each due probe waits for an idle slot 1,500 cycles on average
       (exponential). Past ``STARVE`` (8,192, as the drift runs set it), or
       past ``ACQ_STARVE`` while its CS acquires, it takes a burst boundary
       100 to 300 cycles later
   * - rate change
     - from 15,000 cycles after the training, on for 30,000 cycles, stopped
       for 20,000, on for 20,000, then reversed, to 100,000 cycles
     - idle slot within 200 cycles
   * - still
     - none, 100,000 cycles
     - idle slot within 200 cycles

A run misses when the strobe is more than 2 taps from the eye centre at any
time from the training to the end of its drift, or when the probes take more
than 2% of the 100,000 cycles from the training or from the drift start. Each
setting is run at 200 seeds in each drift direction, 400 runs per case and
2,800 per configuration over the seven drift cases (the three starts, the
three waits and the rate change). The seeds are shared between settings, and
differences of about 20 runs in 2,800 lie within their scatter. With SHARE
77 the probes took at most 1.90% in every run. ``dv/model/loop_model.py
--config all --seeds 200`` prints the figures of the reset values, and its
options ``--case`` and ``--sweep`` select the other cases and settings.

The whole set against the design before ``ACQ_STARVE``, the reversal, the
mean and the lead (runs missing 2 taps of 2,800, and the worst strobe error in
taps):

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Setting
     - One, clk/2
     - Two, clk/2
     - One, clk/4
     - Two, clk/4
   * - before, run per reading, RUN 2
     - 568, 3.15
     - 2,286, 4.97
     - 1,551, 4.14
     - 2,800, 8.53
   * - ``ACQ_STARVE`` 256 only
     - 520
     - 2,196
     - 1,433
     - 2,800
   * - reversal only
     - 557
     - 2,300
     - 1,561
     - 2,800
   * - mean with RUN 2 only
     - 601
     - 2,318
     - 1,614
     - 2,800
   * - mean with RUN 1 only
     - 576
     - 2,263
     - 1,464
     - 2,800
   * - ``ACQ_STARVE`` 256 and reversal, run per reading, RUN 2
     - 510
     - 2,208
     - 1,438
     - 2,800
   * - all of these, without the lead
     - 500, 3.53
     - 2,193, 4.61
     - 1,377, 4.14
     - 2,800, 6.48
   * - reset values, with the lead
     - 487, 3.53
     - 2,160, 4.61
     - 1,353, 4.14
     - 2,800, 6.48

Loop and acquisition fields
  Each field was moved on its own from the reset values, before the lead, at
  one device per channel at clk/2 (500 runs missing of 2,800). A position
  gain of 1/4 (POS_SHIFT 2) missed in 728 runs, RATE_SHIFT 16 in 550 and both together
  in 786. ACQ_SHIFT 2 missed in 585, LEN 13 and 15 in 550 and 587, SETTLE 1
  and 4 in 528 and 554. ACQ POS_SHIFT 1 missed in 748. V carries no drift
  while the CS acquires, so at a gain of 1/2 the position trails the eye by
  the drift of two reading intervals, about one tap, and at a gain of 1
  every reading puts C on the reading. WIDTH_SHIFT 2 missed in 456. It stays
  4 because in the drift runs it turned ``make test-drift_fixed_s5`` into a
  miss at the first step of the drift.

Acquisition starvation
  ``ACQ_STARVE`` matters only when idle slots are scarce, so it was set on
  the waits cases (1,200 runs per configuration).

  .. list-table::
     :header-rows: 1
     :widths: 24 19 19 19 19

     * - ``ACQ_STARVE``
       - One, clk/2
       - Two, clk/2
       - One, clk/4
       - Two, clk/4
     * - none
       - 308
       - 1,050
       - 630
       - 1,200
     * - 128
       - 229
       - 936
       - 488
       - 1,200
     * - 256
       - 220
       - 941
       - 511
       - 1,200
     * - 384
       - 224
       - 959
       - 515
       - 1,200
     * - 512
       - 208
       - 964
       - 523
       - 1,200
     * - 1024
       - 233
       - 989
       - 533
       - 1,200
     * - 2048
       - 231
       - 989
       - 547
       - 1,200

  Values from 128 to 512 lie within the scatter of each other, and all of them
  miss about a quarter less often than none at clk/2 with one device. We take
  256, the reset value of ``STARVE``, so an acquiring CS never waits longer
  than a tracking one at reset, and a probe holds traffic less often than at
  128. The allowance still bounds the probes, so their share does not change.

Persistent error on the mean of both sides
  With THRESH 12 and RUN 2 the mean missed more often than a run of the
  readings' own errors (601 against 568 runs before the other changes). The
  other side's error was taken one reading earlier, before the last
  correction, so the mean lags the start of a drift. The mean already rests
  on a reading of each side, so RUN 1 is enough, and with it the mean misses
  in 500, 2,193 and 1,377 runs against 510, 2,208 and 1,438 for a run of the
  readings' own errors with RUN 2. It starts 0.5 to 0.7 more acquisitions
  per run, and 0.1 more per 100,000 cycles without drift. THRESH 8, 10, 14
  and 16 missed in 599, 543, 502 and 500 runs at one device at clk/2, and 14
  and 16 in 1,399 and 1,415 at clk/4. A run kept per side with RUN 2 missed
  more (581 and 1,540). With differences of up to a whole tap between the
  sides' references, the mean missed in 543 and 1,472 runs against 529 and
  1,532.

Reversal
  Setting V to 0 when a persistent error against V starts an acquisition
  brought the misses of the rate change at one device at clk/2 from 171 to
  158 of 400. Elsewhere it changed the figures by less than their scatter.

Provisional rate
  A rate carried before the window ends was tried from the first to the
  fourth reading in the window. At each such reading ``V = V0 + (A + D) /
  s``, with V0 the rate at the window's opening, D what the provisional rate
  carried since, and s the span from the opening to the reading cut to its
  top 5 bits. The division is a product with a table of 16 reciprocals of 16
  fraction bits and a shift. The window's end then takes ``V0 + (A + D) >>
  LEN``. At one device at clk/2 the three start cases missed in 341, 150,
  143 and 137 runs of 1,200 against 143 without it, and in 137 with a span
  of at least 8,192 cycles. At clk/4 the figures
  were 552, 492 and 506 against 499. A span of one or two readings holds
  the noise of two readings and a whole-tap step, which a rate over that span
  turns into an error larger than the lag it removes, so it is not built.

Allowance bank
  An allowance that starts full and holds more than one probe, with SHARE
  lowered so that share and bank stay within 2% of any 100,000 cycles (bank
  and SHARE of 200 and 73, 300 and 69, 400 and 65, 600 and 57, 1,000 and
  40 cycles), missed in 541 to 708 runs at one device at clk/2 against 500,
  and in 1,690 to 2,008 at one device at clk/4 against 1,377. With two
  devices at clk/2 it missed in 2,204 to 2,481 against 2,193, and at clk/4 in
  2,724 to 2,800 of 2,800. The full bank speeds the first acquisition, but
  the lower share thins the probes of every later one, so it is not built.

Lead of the strobe
  The drift misses of the fourth design came from whole-tap steps that no
  reading had seen while a CS acquired with V at 0 or with an old V. The
  model tried S following C plus 1/8, 3/16 or 1/4 tap in the sign of A once
  A had reached a tap (setting ``lead``). Against the design without it, the
  same seeds at 600 per direction (8,400 runs per configuration) gave these
  misses:

  .. list-table::
     :header-rows: 1
     :widths: 28 24 24 24

     * - Lead
       - One, clk/2
       - Two, clk/2
       - One, clk/4
     * - none
       - 1,577
       - 6,620
       - 4,068
     * - 1/8 tap
       - 1,517
       - 6,545
       - 4,005
     * - 3/16 tap
       - 1,520
       - 6,518
       - 3,991
     * - 1/4 tap
       - 1,548
       - 6,503
       - 3,983

  With 3/16 tap, 149 runs at one device at clk/2 passed that had missed and
  92 missed that had passed, 120 and 18 with two devices, and 96 and 19 at
  clk/4. A quarter tap helps most where readings are far apart but turns
  more runs into misses at one device at clk/2 (182 and 153), and an eighth
  helps least at clk/4, so we take 3/16. A lead dropped whenever ``|A|`` fell
  under a tap again missed in 1,574 runs at 3/16 tap and 1,613 at a quarter,
  against 1,520 and 1,548 for one that keeps its sign (``lead_hold=0``). With
  two devices at clk/4 every run still misses. The 400 runs without drift and
  the 200 wakes of each sleep case did not change. A lead set by a reading
  far off in noise can point the wrong way: the worst start case at one
  device at clk/2 grew from 2.61 to 3.33 taps, in a run that missed by 2.33
  taps without the lead. The lead is fixed, with no register field.

Other remedies tried
  Each of these was added to the model on its own, without the lead
  (``--set lead=0`` with the settings ``restart``, ``reopen``, ``acq_mean``,
  ``acq_rate``, ``acc_mean``, ``acq_windows`` and ``start_gain``), and none
  was built. The figures are the misses at 200 seeds per direction at one
  device at clk/2, two devices at clk/2 and one device at clk/4, against
  500, 2,193 and 1,377.

  * An open window restarted by a mean over THRESH against the sign of A
    missed in 499, 2,192 and 1,380 runs. Against the sign of V, with V set
    to 0 as at a reversal, it missed in 493, 2,197 and 1,394, and with V set
    to 0 but the window left running in 491, 2,195 and 1,379. At clk/4 a
    restart keeps V at 0 for a whole new window while readings are 5,300
    cycles apart. The position gain of 1 sets C on each reading whatever V
    is, so clearing a wrong V removes only what it carried since the latest
    reading.
  * A threshold of 6 or 8 (THRESH 12 otherwise) for the first four readings
    after a window ends missed in 583, 2,159 and 1,378 runs, and 541, 2,178
    and 1,362. These start 1.3 and 0.6 more acquisitions per run at one
    device at clk/2.
  * The F step in an acquisition taken from the mean of both sides missed in
    540, 2,470 and 1,643 runs. The other side's error was taken before the
    last correction, so half of it is counted twice.
  * The loop's rate gain kept in an acquisition missed in 510, 2,162 and
    1,359 runs at RATE_SHIFT, and 494, 2,166 and 1,364 at half that gain.
  * A summed from the mean of both sides, which keeps a difference between
    the sides' references out of the window's sum, missed in 515, 2,156 and
    1,343 runs.
  * Two windows, the first of 8,192 cycles, missed in 542, 2,141 and 1,174
    runs, and the position gain of 1 for the reading that starts an
    acquisition in 521, 2,143 and 1,222. Both help where readings are far
    apart and cost more at one device at clk/2.

Sleep cap
  The sleep cases learn the rate from a drift starting 3,000 cycles after the
  training, then sleep from 40,000 cycles with V set to the true rate with an
  error of up to 20%. A sleep of 15,000 cycles has 3 taps of drift that
  continues after the wake. A sleep of 1,000,000 cycles has an unseen drift
  of 0 to 6 taps that stops within it, and a sensor step of 2.5 taps. The
  wake applies the estimate, and the verify runs up to four rounds on the
  ladders.

  .. list-table::
     :header-rows: 1
     :widths: 14 43 43

     * - SLEEP_CAP
       - 15,000 cycles
       - 1,000,000 cycles
     * - 0
       - 3.74 taps, 2.00 rounds
       - 6.18 taps, 1.93 rounds, at most 3
     * - 2
       - 1.80 taps, 1.39 rounds
       - 4.18 taps, 1.65 rounds, at most 2
     * - 3
       - 1.80 taps, 1.03 rounds
       - 3.48 taps, 1.71 rounds, at most 2
     * - 4
       - 1.80 taps, 1.04 rounds
       - 4.48 taps, 1.74 rounds, at most 2
     * - 8
       - 1.80 taps, 1.04 rounds
       - 8.48 taps, 2.60 rounds, at most 4
     * - 15
       - 1.80 taps, 1.04 rounds
       - 15.48 taps, 82 of 200 verifies failed

  Each figure is the largest distance of C from the eye centre at the wake
  before the verify, then the mean number of verify rounds, over 200 wakes at
  one device at clk/2. Once the cap is reached the residual is the unseen
  drift less the cap. A round's ladder reaches about 3.5 taps above and 4.5
  taps below the edge estimate, and the rate may point either way, so one
  round covers a residual of about 3 taps of either sign. A cap of half the
  largest unseen drift keeps the residual inside one round. With 3 taps that
  holds for up to 6 taps of unseen drift, and the drift of the 15,000-cycle
  sleeps is carried in full, where a cap of 2 taps leaves one tap to the
  verify. No verify failed at caps of 0 to 8 taps. A residual beyond about
  11 taps, three saturated rounds of 3.5 taps and a last one under a tap,
  fails the verify and turns the wake into a full training.

These values still miss 2 taps in 487 of 2,800 model runs of one device per
channel at clk/2, mostly in the rate change (130 of 400) and the waits
(217 of 1,200), and in 1 of 400 runs without drift. With two devices per
channel or at clk/4 a CS gets one reading every 5,300 cycles, and at clk/4
with two devices one every 10,600 cycles, while the drift moves a tap every
5,000 cycles. A drift that starts after the first acquisition has ended
therefore passes 2 taps before a persistent error can be seen, and 2,160,
1,353 and all 2,800 runs miss.

Predicted offsets
~~~~~~~~~~~~~~~~~

Each CS keeps a reference prediction REF (Q7.8 with two guard bits). While
the predictor is enabled, the pending offset is ``Pend = P - REF`` at full
precision, with P the latest prediction. Pend is 0 while the predictor is
disabled, and from a request for a reference until its answer. Pend is taken
into S through the moves of the live strobe and the apply, which change REF
by whole taps, so C does not change when a tap moves between Pend and S.

The alignment code of a CS is the sensor code of the last prediction for
which ``floor(Pend + 1/2)`` was 0, or the code of its training or set. When the
predictor is enabled (``PRED_CTRL.EN`` going from 0 to 1), every tracker sets
REF of each CS to the prediction of its alignment code before any offset is
applied, so a trained strobe never moves by itself (design review DR-18). A
set load asks for the prediction of the set's ALIGN in the same way. After
any such request the pending offset of that CS stays 0 until the answer has
arrived, and it is then computed from the latest prediction. A firmware write
of the live codes sets REF to the latest prediction, so Pend is 0 after it.

Error budget
~~~~~~~~~~~~

The strobe's error in a burst is the distance from S to the eye's centre.
Once the rate is known the estimate follows the midline of the drift's
whole-tap steps, so the whole code (half a tap) and the steps (half a tap)
give at most ``1 + b``, with b the distance from C to that midline. Just
after a step that no probe has seen, while acquiring, the estimate follows
the steps themselves and the error is at most ``1.5 + b``. The drift target
of 2 taps therefore needs b below 1 tap once acquired and below half a tap
while acquiring.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - Part of b
     - Assumed
     - Model, worst
     - Measured by
   * - training's centre
     - 0.25
     - 0.31
     - ``make test-drift_train_centre``
   * - references
     - 0.1
     - 0.13
     - ``make test-trk_unit`` (reference cases) and
       ``make test-drift_residuals``
   * - reading noise
     - 0.3 per reading
     - 0.68
     - ``make test-trk_probe_unit`` and ``make test-drift_rungs``
   * - the rate's residual, with the steps
     - none
     - 0.86
     - ``make test-trk_unit`` (acquisition cases) and the drift runs
       ``make test-drift_fixed``, ``make test-drift_variable`` and their
       seeded targets
   * - predictor error
     - 0.05
     - 0.11
     - ``make test-pred_unit`` and ``make test-drift_sensor``

Each figure is the model's worst distance of C from the midline with only
that part present, after the first acquisition, at the reset values. With
all parts present the model's worst b was 1.18 taps and its worst strobe
error 1.96 taps, because the parts do not peak together. The reading noise
and the rate's residual take most of the budget. With a position gain of
1/2 the estimate follows part of each step, which counts as distance from the
midline but brings S closer to the eye. The strobe error itself is what the
drift runs measure against 2 taps.

Probe allowance
~~~~~~~~~~~~~~~

Every channel keeps a probe allowance that limits the channel time its
tracker probes take. The allowance is a count of cycles with 12 fraction bits.
It gains ``SHARE / 4096`` cycle in every cycle (``TRK_ALLOW.SHARE`` of the
channel, 77 at reset, which is 1.88%), and every tracker probe, acquisition
probes included, pays one cycle for each cycle of its channel time. Training
and verify reads do not draw on it. The allowance is 0 after reset, the first
gain arrives 6 cycles after reset ends, and ``TRK_ALLOW.LEVEL`` reads its whole
cycles. Bounds and the cap follow a change of the configuration within 4
cycles.

The channel takes a tracker probe only when the allowance is at least the
probe's bound ``B``, and a probe's channel time never exceeds ``B``, so the
allowance never goes below zero. The probes of a channel therefore take at
most ``SHARE / 4096`` of its cycles counted from reset, and at most that share
plus the cap in any window. With ``SHARE`` = 0 no tracker probe runs.

Channel time
  A probe's channel time starts in the cycle its CS# falls. It ends in the
  first cycle in which both of these hold: both CS# have been high for
  ``max(HMIN, 1)`` cycles, and the probe's last word returned (``rx_valid``)
  at least 5 cycles earlier. The probe's burst is the one that ended, so
  ``HMIN`` is that of the probe's CS. It also ends in a cycle in which the next burst's
  CS# falls, if that comes first. The probe pays for every cycle from its
  start up to, not including, its end. With ``t_fall`` the cycle CS# falls,
  ``t_rise`` the first cycle both CS# are high again and ``t_last`` the cycle
  of the last word, that is ``max(t_rise + max(HMIN, 1), t_last + 5) - t_fall``
  cycles. The 5 cycles after the last word are the read path's drain, after
  which the sequencer can start the next op.

Bound
  A tracker probe has a CS# limit of its own, ``L = min(CS_MAX, (2*LAT + 10)
  * K + 1)`` cycles: the longest CA phase (4 periods), both latency counts in
  either latency mode, the 4 data periods and 2 spare periods for RWDS pauses.
  A probe that would pass ``L`` is cut and gives no reading, like a probe cut
  at ``CS_MAX``. The bound is ``B = L + 36 - K``: after CS# rises the last
  word returns at most ``31 - K`` cycles later, because the channel allows a
  receive delay of at most 31 cycles, and the drain adds 5. ``HMIN`` is at
  most 15 and always fits in that time. ``LAT``, ``CS_MAX`` and ``K`` are
  those of the probe's CS.

Cap
  The allowance gains only while its whole part is below the cap, the larger
  ``B`` of the enabled CS of the channel. It can pass the cap by two gains,
  less than one eighth of a cycle, so ``TRK_ALLOW.LEVEL`` never reads more
  than the cap while the cap holds or grows. When the cap falls (a CS is
  disabled or its bound shrinks), the allowance already gathered is kept and
  gains nothing until probes have spent it below the new cap. A full
  allowance pays for one probe, so probes do not bunch after a long wait,
  and the share in a window exceeds ``SHARE / 4096`` by at most the largest
  cap in force in that window.

The figures for one device per channel at clk/2 (``K`` = 2) with fixed
latency 6, ``HMIN`` up to 7 and the PHY model's receive delay ``r`` of 4 to 10
cycles:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Quantity
     - Value
     - Note
   * - CS# low of a probe
     - 39 cycles
     - 3 CA, 12 latency and 4 data periods, plus one cycle
   * - Channel time
     - 46 to 52 cycles
     - ``39 + r + 3``
   * - ``L``, ``B`` and cap
     - 45, 79, 79 cycles
     -
   * - Allowance gained per 3,000 cycles
     - 56.4 cycles
     - one probe every ``PERIOD`` = 3,000 cycles finds it full
   * - Probes sustained
     - one per 2,660 cycles
     - at 50 cycles a probe
   * - Share in 100,000 cycles
     - at most 1.96%
     - ``1.88% + 79 / 100,000``

An acquisition probes faster than the allowance pays for once it has spent
the cap, so its probes come at the sustained rate, about one per 2,660 cycles
here, and normal probing leaves room for about 4 extra probes per 100,000
cycles. Two devices on a channel, or clk/4, share the allowance at a longer
``PERIOD``.

Drift predictor
---------------

The predictor maps the 10-bit sensor code X (``temp_code``, taken when
``temp_valid`` is high) to a tap offset. ``temp_valid`` is a one-cycle strobe
for each new sensor code. A sensor code is always taken in its own cycle, and
its prediction is broadcast exactly 9 cycles after ``temp_valid`` while the
predictor stays enabled, so no reading waits or is replaced. A sensor code is
taken from the second cycle after the access cycle of the write that sets
``PRED_CTRL.EN``. Tracker requests
for a reference prediction are accepted in cycles without a sensor code, the
two channels taking turns. The code range is cut into at
most 64 segments whose widths are powers of two and which start on a multiple
of their width.

The segment index comes from two table cells. Cell 1 (128 entries, addressed
by ``X[9:3]``) gives RAIL (5 bits) and ARAIL1 (6 bits). Cell 2 (256 entries,
addressed by ``{RAIL, X[2:0]}``) gives ARAIL2 (3 bits). The index is
``ARAIL1 + ARAIL2`` modulo 64. Each segment entry holds LG (log2 of its width,
0 to 10) and the coefficients C0, C1 and C2. The offset inside the segment is
``d = X & ((1 << LG) - 1)``.

Coefficients are 18-bit two's complement numbers with these scales:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Coefficient
     - Value
   * - C2
     - ``C2 * 2^-30`` taps per code squared
   * - C1
     - ``C1 * 2^-19`` taps per code
   * - C0
     - ``C0 * 2^-8`` taps

The evaluation uses Horner's form, with ``rnd(a, n) = (a + 2^(n-1)) >> n``
and an arithmetic shift:

.. code-block:: text

   t = C2 * d                      exact
   u = sat18(C1 + rnd(t, 11))
   v = u * d                       exact
   y = sat16(C0 + rnd(v, 11))      Q7.8, signed 16 bits

``sat18`` and ``sat16`` saturate to the signed range. Wherever no saturation
occurs, ``y`` is within one unit of the last place (``2^-8`` tap) of the
float64 value of ``C2*2^-30*d^2 + C1*2^-19*d + C0*2^-8``. A prediction reaches
the trackers at most 16 cycles after its ``temp_valid``.

The tables are written and read through APB only while the predictor is
disabled (``PRED_CTRL.EN`` = 0).

Power manager
-------------

``pwr_req`` is synchronized by two flops and answered by ``pwr_ack`` in a
four-phase handshake. The SoC may stop ``clk`` after ``pwr_ack`` rises, and
restarts it before ``pwr_req`` falls.

Entry
~~~~~

When ``pwr_req`` rises:

* ``sys_awready`` and ``xip_arready`` fall at once. ``sys_arready`` falls
  once every accepted write has all its data (design review DR-16). W, R and
  B keep flowing.
* Prefetch and tracker probes stop. No tracker probe's CS# falls later than
  ``6 + max(HMIN, 1)`` cycles after the first rising edge of ``clk`` at which
  ``pwr_req`` is high. ``HMIN`` is that of the CS that ended the last burst
  before the probe, which may be the other CS of the channel, because both
  CS# stay high for it first. A probe that the channel took before that still
  runs. The channel takes a probe only with the sequencer idle, so its CS#
  falls at most ``5 + max(HMIN, 1)`` cycles after the take, with the same
  ``HMIN``. A probe picked but not taken is withdrawn, and no probe is
  picked again until ``pwr_ack`` has fallen. The entry starts only when no training,
  verify or ratio switch runs or waits on either channel.
* The entry starts when both channels are idle (queues empty, nothing
  outstanding on either port, no op running on the PHY), no commit holds
  either channel, and no CS is in a wake, the pulse and wake time of an
  ``MNT`` wake included. An ``MNT`` register write may still wait for the
  slot. It goes to a disabled CS, so it may run before, between or after the
  entry ops of its channel. Each CS whose active ``EN`` is 1 then gets the sleep template chosen by ``PWR_CTRL.MODE[c]``
  as a register-write op, template 5 for deep power-down (0) or template 6
  for hybrid sleep (1).
* ``pwr_ack`` rises when every entry op has ended.

A transaction is outstanding from its AR or AW handshake until its last R
beat or its B handshake, whatever holds it: its queue, the same-ID rule, a
commit, missing W data, or a master that keeps ``RREADY`` or ``BREADY`` low.
An XIP read is outstanding until its last R beat. ``pwr_ack`` therefore never
rises while any transaction is outstanding on either port, and the master
must keep taking R beats and B responses while it waits for ``pwr_ack``.

``PWR_CTRL.MODE`` is sampled per CS in the cycle the entry starts. A write
that ends before ``pwr_req`` rises applies to this entry, one that ends after
``pwr_ack`` has risen applies to the next, and one in between may apply to
either.

A CS whose active ``EN`` is 0 when the entry starts takes no part in the
sleep cycle. It gets no entry op and no wake pulse, and its ``PWR_STATUS``
state changes only through its own ``MNT`` wake ops, which run as outside a
sleep cycle.

From the start of its entry op to the end of its wake time every op to that
CS is held back, probes, training, verify and ``MNT`` ops included. Only the
power manager's own ops reach it.

The time from ``pwr_req`` rising to ``pwr_ack`` rising is at most
``T_drain + 8`` cycles plus, on the slower channel, ``T_reg + 8`` cycles
for each CS that enters sleep. ``T_drain`` runs from ``pwr_req`` rising until
the last outstanding transaction, training, verify, ratio switch, ``MNT`` op and wake
of either channel has ended. It depends on the masters, so the controller
bounds it only for a master that keeps ``RREADY`` and ``BREADY`` high and
sends the W data of accepted writes without waiting for other responses. For
such a master ``T_drain`` is at most the larger over the two channels of
the sum of:

* ``CS_MAX + max(HMIN, 1)`` cycles for every burst of the outstanding
  traffic and XIP line fills, counted as the splitting rules cut them, and
  then ``31 + 16`` cycles for the words of the last read burst to return
  plus one cycle for every R beat still owed on the busier port;
* ``291 * T_pat`` for every training running or queued, and
  ``9 * T_pat + 160`` for every verify, a ratio switch counting as a verify
  and a training;
* the commit or ``MNT`` op running on the channel, with its wake time if it
  wakes a CS.

Here ``T_reg = (BEATS/2 + 1) * K + 1 + max(HMIN, 1)``, with ``BEATS`` of
template 5 or 6 and ``K`` and ``HMIN`` of the CS, and ``T_pat = (CA + 2*LAT +
8 + 6) * K + max(HMIN, 1) + 48``, with ``CA`` the CA periods of template 4.
``T_pat`` bounds one pattern read of a training or verify together with the
return of its words (at most 31 cycles of receive delay) and its compare,
because each read waits for the result of the one before.

Exit
~~~~

When ``pwr_req`` falls after ``pwr_ack`` has risen, the two channels wake in
parallel. The CS that the entry put to sleep get their wake pulses
(``WAKE_PULSE`` cycles with CS# low and no CK) back to back, with the CS#
high minimum between them, and their wake times (``WAKE_TIME`` cycles) then run together.
Each CS then has its whole pending predicted offset applied and is verified
with a short verify, one after the other. A verify starts only once the tracker
has moved the live codes of its CS by that offset, which waits for the answer
to a reference request still out at the apply (design review DR-58). The power
manager waits for this at most 64 cycles after the apply and then starts the
verify anyway. An enable with a verify waits in the same way. No
configuration template is sent at wake, because the device keeps its
configuration register in both sleep modes. A failed verify runs a full training and sets
``PWR_STATUS.RETRAINED[c]`` and ``ERR.VERIFY_FAIL[c]``. A CS that is still
unusable after that training sets ``ERR.WAKE_ERR[c]``. A CS whose active
``EN`` is 0 at the end of its wake time has its pending offset applied but
is not verified, and is awake (state 0) from then on. ``pwr_ack`` falls
when every CS has finished, and the ports accept again.

The time from ``pwr_req`` falling to ``pwr_ack`` falling is at most ``8 +``
the largest over the two channels of::

   sum(WAKE_PULSE + max(HMIN, 1) + 8) + max(WAKE_TIME)
     + sum(232 + 9 * T_pat + F * 291 * T_pat)

cycles, with the first sum and the maximum over the CS woken on the channel,
the last sum over those of them that are verified, ``F`` = 1 for a CS whose
verify fails and 0 otherwise, and ``T_pat`` as under Entry.

Crossings
~~~~~~~~~

* ``pwr_req`` falls before ``pwr_ack`` has risen: the entry completes,
  ``pwr_ack`` rises, and the exit follows.
* ``pwr_req`` rises again before ``pwr_ack`` has fallen: the exit completes
  and ``pwr_ack`` falls before a new entry starts. The exit samples the
  request only in its last cycle, so a pulse that rises and falls again
  while ``pwr_ack`` is still high starts no entry. The four-phase rule
  forbids such a pulse, and the SoC must keep ``pwr_req`` low until it has
  seen ``pwr_ack`` fall.
* A training that runs or waits when ``pwr_req`` rises ends before the entry
  ops. A training requested during the sleep cycle runs after the wake.
* A commit is not started during a sleep cycle, as given under the ordering
  rules.

Hybrid sleep keeps the device contents. Deep power-down loses them, and a
device woken from it returns unknown data for every address until it is
written again. Both keep the device's configuration register.

XIP lines follow the device. Every XIP line of a CS is marked stale no later
than the start of that CS's entry op for deep power-down, so no XIP read
accepted after the wake is answered from a line filled before the entry. The
XIP port is idle at that point, so such a line has no reader and is freed at
once. Lines of a CS in hybrid sleep stay valid and may hit after the wake.
Marking lines of other CS stale as well is allowed, because it changes only
the timing of later hits.

Firmware needs no flush around a deep power-down that it sends itself through
``MNT``. Such an op reaches only a disabled CS, and no XIP read reaches a
disabled CS. The commit that disabled the CS marked every line stale, and the
commit that enables it again does so once more.

Clock gates
~~~~~~~~~~~

Each channel datapath, the XIP line store and the predictor pipeline has its
own clock gate. An enable is high from one cycle before its datapath is used
until ``PWR_CTRL.HOLD`` cycles after its last use (4 by default). Every
enable comes straight from a flop, so the channel enable stays high for the
cycle after a use even with a hold of 0. CK runs only while a CS# is low.

Every use opens its gate early enough by itself, so the hold is not needed
for correct operation. It only keeps a gate from switching off between uses
a few cycles apart. Each hold cycle is spent again after every tracker
probe, which is why the default is short.

Registers
---------

APB4, 32-bit. Reads take one wait state, except reads of the predictor
tables, which take two. Writes take none. A read whose setup phase falls in
reset takes one wait state more. ``PSLVERR`` is given in these cases:

* an address outside the map below;
* a write to ``MNT`` while it is busy, with a KIND other than OP_REG or
  OP_WAKE, or for a CS that is enabled or has a commit pending;
* any access to the predictor tables (0x1200 to 0x1BFF) while
  ``PRED_CTRL.EN`` is 1;
* a write to the predictor tables whose ``PSTRB`` is not 0xF, because their
  entries are written whole.

An erroneous read returns zero and an erroneous write changes nothing. A
write updates only the bytes whose ``PSTRB`` bit is set. Writes to read-only
fields are ignored.

Access types: RW read-write, RO read-only, W1C write one to clear, W1S write
one to set, SH a shadowed read-write field (reads return the shadow, which
becomes active on a commit), LIVE a read-write field that reads the value in
use, which the hardware may also change, and whose write takes effect at the
next burst.

Map
~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ID
     - block identifier
   * - 0x004
     - CTRL
     - global control
   * - 0x008
     - SCHED
     - write priority settings
   * - 0x00C
     - COMMIT
     - commit requests
   * - 0x010
     - STATUS
     - channel state
   * - 0x014
     - ERR
     - sticky errors
   * - 0x018
     - IRQ_EN
     - interrupt enables
   * - 0x01C
     - IRQ
     - pending interrupts
   * - 0x020
     - MNT
     - maintenance operation
   * - 0x028, 0x02C
     - CH0, CH1
     - per-channel settings
   * - 0x040 to 0x04C
     - PATTERN0 to 3
     - 16-byte training pattern
   * - 0x060
     - TRAIN
     - training requests
   * - 0x070
     - PWR_CTRL
     - sleep modes and clock-gate hold
   * - 0x074
     - PWR_STATUS
     - power state per CS
   * - 0x100 + 0x40*cs
     - CS registers
     - eleven registers per CS, cs = 0 to 3
   * - 0x400 to 0x4FF
     - TMPL
     - template table, 16 entries of four words
   * - 0x800 + 0x20*n
     - TSET
     - stored training sets, n = 2*cs + ratio = 0 to 7
   * - 0xC00 + 0x20*cs
     - TRK
     - tracker settings and counters, cs = 0 to 3
   * - 0xC80 + 0x10*cs
     - TRK_ACQ, TRK_REF, TRK_EST
     - acquisition settings, edge references and offset estimate, cs = 0 to 3
   * - 0xCC0 + 0x4*ch
     - TRK_ALLOW
     - probe allowance, ch = 0 or 1
   * - 0x1000 to 0x1BFF
     - PRED
     - predictor control, status and tables

Every other address is unmapped, including 0x024, 0x030 to 0x03C, 0x050 to
0x05C, 0x064 to 0x06C, 0x078 to 0x0FF, offsets 0x2C to 0x3C of each CS block,
0x200 to 0x3FF, 0x500 to 0x7FF, 0x900 to 0xBFF,
0xCC8 to 0xFFF, 0x1008 to 0x11FF, 0x1C00 to 0x1FFF and 0x2000 to 0x3FFF.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 8 12 42

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ID
     - [31:0]
     - ID
     - RO
     - 0x454C5301
     - block identifier
   * - CTRL
     - [1:0]
     - PF_DEPTH
     - RW
     - 1
     - XIP prefetch depth in lines, 0 to 2. 3 is reserved
   * - SCHED
     - [7:0]
     - WR_AGE
     - RW
     - 0x10
     - writes go first once the oldest queued write has waited more than
       ``WR_AGE*16`` and at most ``(WR_AGE+1)*16`` cycles, counted in ticks of
       a free-running 16-cycle counter
   * - SCHED
     - [11:8]
     - WMARK
     - RW
     - 6
     - writes go first while the queue holds at least WMARK writes that
       still have bytes to hand over. 0 disables, values above 8 never
       trigger. Priority only picks between bursts, and reads still go when
       no write is ready
   * - COMMIT
     - [3:0]
     - CS
     - W1S
     - 0
     - request a commit of each CS. Reads 1 while the commit is pending
   * - COMMIT
     - [11:8]
     - SEND
     - W1S
     - 0
     - with the CS bit, send configuration template 8+cs before applying.
       Reads 1 while pending
   * - STATUS
     - [1:0]
     - IDLE
     - RO
     - 0b11
     - channel queue empty, no burst running and no read outstanding
   * - STATUS
     - [2]
     - MNT_BUSY
     - RO
     - 0
     - a maintenance operation is pending or running
   * - STATUS
     - [3]
     - TRAIN_BUSY
     - RO
     - 0
     - a training or a short verify runs on some channel
   * - ERR
     - [1:0]
     - TIMEOUT
     - W1C
     - 0
     - RWDS timeout on a traffic read, per channel
   * - ERR
     - [5:2]
     - REFUSED
     - W1C
     - 0
     - commit refused, per CS
   * - ERR
     - [9:6]
     - TRAIN_FAIL
     - W1C
     - 0
     - a training failed, per CS
   * - ERR
     - [13:10]
     - TRK_ERR
     - W1C
     - 0
     - tracked eye below ``TRK_CFG.MIN_EYE``, per CS
   * - ERR
     - [17:14]
     - VERIFY_FAIL
     - W1C
     - 0
     - a switch or wake verify failed, per CS
   * - ERR
     - [21:18]
     - WAKE_ERR
     - W1C
     - 0
     - a verify and its retraining both failed, so the CS lost its VALID codes
   * - ERR
     - [25:22]
     - TRAIN_DONE
     - W1C
     - 0
     - a full training ended successfully, per CS. This is an event, not an
       error, and a passed verify does not set it
   * - IRQ_EN
     - [25:0]
     - EN
     - RW
     - 0
     - interrupt enable per ERR bit
   * - IRQ
     - [25:0]
     - PEND
     - RO
     - 0
     - ``ERR & IRQ_EN``. ``irq`` is high while any bit is set
   * - MNT
     - [1:0]
     - CS
     - RW
     - 0
     - global CS of the operation
   * - MNT
     - [6:4]
     - KIND
     - RW
     - 0
     - 3: register write (OP_REG), 4: wake pulse (OP_WAKE). A write with
       another value is ignored and answered with ``PSLVERR``
   * - MNT
     - [11:8]
     - TMPL
     - RW
     - 0
     - template entry of a register write
   * - MNT
     - [31]
     - BUSY
     - RO
     - 0
     - set by a write to MNT, cleared when the operation has ended with
       CS# high
   * - CH0, CH1
     - [4:0]
     - RX_DELAY
     - RW
     - 10
     - receive delay of the channel's PHY in cycles, written by training
       step 2. The sequencer counts returned words against emitted periods
       and does not need it. When a training writes it in the same cycle as
       APB, the training's value is kept
   * - PATTERN0 to 3
     - [31:0]
     - BYTES
     - RW
     - 0
     - training pattern, byte ``i`` in PATTERN[i/4] bits [8*(i%4)+7:8*(i%4)]
   * - TRAIN
     - [3:0]
     - START
     - W1S
     - 0
     - train CS ``c``. Reads 1 from the write until that training ends. A
       start for a disabled CS fails at once and does not set the bit
   * - TRAIN
     - [4]
     - ALL
     - W1S
     - 0
     - train every CS whose active ``EN`` is 1. Reads 0
   * - PWR_CTRL
     - [3:0]
     - MODE
     - RW
     - 0
     - sleep mode per CS, 0 deep power-down, 1 hybrid sleep
   * - PWR_CTRL
     - [15:8]
     - HOLD
     - RW
     - 4
     - clock-gate idle hold in cycles, 0 to 255
   * - PWR_STATUS
     - [7:0]
     - STATE
     - RO
     - 0xAA
     - power state of CS ``c`` in bits [2c+1:2c]. 0 awake, 1 entering sleep,
       2 asleep or possibly asleep, 3 waking
   * - PWR_STATUS
     - [8]
     - ACK
     - RO
     - 0
     - the level of ``pwr_ack``
   * - PWR_STATUS
     - [15:12]
     - RETRAINED
     - RO
     - 0
     - the last wake verify of the CS failed and a training ran

Unlisted bits are reserved, read zero and ignore writes. The IDLE reset value
holds once reset has ended.

``ERR`` holds the only W1C fields of the map. When a write of 1 to an ``ERR``
bit falls in the cycle in which the hardware sets that bit, the bit stays set,
so no event is lost. The other bits of the write clear as usual, and ``IRQ``
and ``irq`` follow the bit that stayed set.

Per-CS registers
~~~~~~~~~~~~~~~~

At 0x100 + 0x40 * cs. BASE, CFG, TIMING, WAKE_PULSE and WAKE_TIME are
shadowed. STROBE and the two DESKEW registers read the live codes, which
training, set loads and the tracker also change. A write to any of the three
loads all nine codes and VALID of the CS at once, taking the bytes not
written from the live values of that cycle, and clears TRACKED.

A write that falls in the cycle in which a training result, a set load or a
verify move of the same CS reaches its tracker is lost. The load is made as if
the write had not happened: the three registers read the loaded codes
afterwards, VALID and TRACKED are as the load leaves them, and the write
queues no window measurement. A write in the cycle in which the live VALID
of the CS is cleared, after a verify or a ratio switch whose training failed,
is kept with the VALID it writes.

.. list-table::
   :header-rows: 1
   :widths: 14 10 14 8 12 42

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - BASE (+0x00)
     - [31:12]
     - BASE
     - SH
     - 0
     - address bits [31:12] of the region
   * - CFG (+0x04)
     - [0]
     - EN
     - SH
     - 0
     - CS enabled
   * - CFG
     - [1]
     - VAR_LAT
     - SH
     - 0
     - 1: variable latency, 0: fixed (always twice the count)
   * - CFG
     - [2]
     - WRAP_MODE
     - SH
     - 0
     - device configured for wrap bursts of WRAP_LG
   * - CFG
     - [3]
     - CK_DIV
     - SH
     - 0
     - 0: CK at clk/2, 1: CK at clk/4
   * - CFG
     - [8:4]
     - LAT
     - SH
     - 6
     - initial access count in CK periods, 3 to 16
   * - CFG
     - [11:9]
     - WRAP_LG
     - SH
     - 5
     - device wrap size ``2^WRAP_LG`` bytes, 4 to 7 (16 to 128 bytes)
   * - CFG
     - [15:12]
     - SIZE_LG
     - SH
     - 0
     - region size ``4 KB << SIZE_LG``
   * - CFG
     - [19:16]
     - PAGE_LG
     - SH
     - 10
     - page size ``2^PAGE_LG`` bytes, 7 to 15
   * - TIMING (+0x08)
     - [11:0]
     - CS_MAX
     - SH
     - 1333
     - CS# low limit in cycles (4 us)
   * - TIMING
     - [15:12]
     - HMIN
     - SH
     - 2
     - CS# high minimum in cycles
   * - TIMING
     - [23:16]
     - TIMEOUT
     - SH
     - 32
     - RWDS timeout in returned periods
   * - WAKE_PULSE (+0x0C)
     - [15:0]
     - PULSE
     - SH
     - 100
     - wake pulse width in cycles
   * - WAKE_TIME (+0x10)
     - [23:0]
     - TIME
     - SH
     - 50000
     - wake time in cycles (150 us)
   * - STROBE (+0x14)
     - [7:0]
     - CODE
     - LIVE
     - 0
     - strobe delay code
   * - STROBE
     - [31]
     - VALID
     - LIVE
     - 0
     - CS holds usable codes. Traffic to a CS with VALID = 0 gets SLVERR
   * - DESKEW_LO (+0x18)
     - [29:0]
     - DQ0 to DQ5
     - LIVE
     - 16 each
     - deskew code of DQ[i] in bits [5i+4:5i]
   * - DESKEW_HI (+0x1C)
     - [9:0]
     - DQ6, DQ7
     - LIVE
     - 16 each
     - DQ6 in [4:0], DQ7 in [9:5]
   * - TR_STATUS (+0x20)
     - [0]
     - BUSY
     - RO
     - 0
     - a training or short verify of the CS runs
   * - TR_STATUS
     - [1]
     - DONE
     - RO
     - 0
     - the last training or verify ended successfully
   * - TR_STATUS
     - [2]
     - FAIL
     - RO
     - 0
     - the last training failed
   * - TR_STATUS
     - [7:4]
     - REASON
     - RO
     - 0
     - reason code of that failure, 0 after a success
   * - TR_STATUS
     - [8]
     - VERIFIED
     - RO
     - 0
     - the last update came from a passed short verify
   * - TR_STATUS
     - [9]
     - RETRAINED
     - RO
     - 0
     - the last update came from a training run after a failed verify
   * - TR_CK (+0x24)
     - [8:0]
     - TAPS_PER_CK
     - RO
     - 0
     - CK period in taps measured at clk/2 by the last successful training
   * - TR_EYE (+0x28)
     - [7:0]
     - EARLY
     - RO
     - 0
     - start of the common window of the last successful training
   * - TR_EYE
     - [15:8]
     - LATE
     - RO
     - 0
     - end of that window
   * - TR_EYE
     - [23:16]
     - CENTRE
     - RO
     - 0
     - its centre

The reset values of the whole registers are CFG 0x000A0A60, TIMING
0x00202535, DESKEW_LO 0x21084210 and DESKEW_HI 0x00000210.

``TR_STATUS`` keeps the outcome of the last training or verify of the CS.
Every outcome rewrites DONE, FAIL, REASON, VERIFIED and RETRAINED together,
and ``TR_CK`` and ``TR_EYE`` change only on a successful full training.

A ratio switch and a wake verify of one CS never overlap, because the entry
waits for a running switch and no switch starts from ``pwr_req`` rising
until ``pwr_ack`` falls. ``TR_STATUS`` therefore shows the outcome that ended
last: that of the wake verify (or of its training) after a switch that ended
before the entry, and that of the switch when the switch runs after
``pwr_ack`` has fallen.

Stored training sets
~~~~~~~~~~~~~~~~~~~~

Set ``n = 2*cs + ratio`` is at 0x800 + 0x20*n. Every field is RW and resets
to 0, so every set starts with VALID = 0 and REF_OK = 0. Words +0x18
and +0x1C are reserved. They read 0 and ignore writes.

A training, a ratio switch and a set write-back write a whole set at once.
When such a write and an APB write reach the same set in one cycle, the
hardware's write is kept and the APB write is lost.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 62

   * - Word
     - Bits
     - Field
     - Meaning
   * - +0x0
     - [7:0]
     - STROBE
     - strobe code
   * - +0x0
     - [17:8]
     - ALIGN
     - sensor code at which the codes were aligned
   * - +0x0
     - [31]
     - VALID
     - the set holds usable codes
   * - +0x4
     - [29:0]
     - DQ0 to DQ5
     - deskew code of DQ[i] in bits [5i+4:5i]
   * - +0x8
     - [9:0]
     - DQ6, DQ7
     - deskew codes, DQ6 in [4:0]
   * - +0x8
     - [23:16]
     - EARLY
     - early edge estimate
   * - +0xC
     - [7:0]
     - LATE
     - late edge estimate
   * - +0xC
     - [24:16]
     - DRIFT
     - drift term R at the time the set was written, signed taps
   * - +0x10
     - [11:0]
     - KREF_E
     - reference of the early side, signed taps with 8 fraction bits
   * - +0x10
     - [27:16]
     - KREF_L
     - reference of the late side, in the same format
   * - +0x10
     - [31]
     - REF_OK
     - both references are measured ones. With 0, a load of the set is
       followed by a window measurement at its codes (see Codes without
       references)
   * - +0x14
     - [8:0]
     - FRAC
     - centre estimate minus STROBE, signed taps with 8 fraction bits
   * - +0x14
     - [31:16]
     - WIDTH
     - common eye width W, taps with 8 fraction bits

Tracker registers
~~~~~~~~~~~~~~~~~

At 0xC00 + 0x20 * cs.

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 8 10 40

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - TRK_CFG (+0x00)
     - [15:0]
     - PERIOD
     - RW
     - 3000
     - probe period in cycles, 0 stops probing
   * - TRK_CFG
     - [23:16]
     - MIN_EYE
     - RW
     - 8
     - minimum tracked eye width ``L - E`` in taps
   * - TRK_CFG
     - [24]
     - AUTO_RETRAIN
     - RW
     - 0
     - request a training on a tracker error
   * - TRK_CFG
     - [25]
     - EN
     - RW
     - 1
     - tracking enabled
   * - TRK_STARVE (+0x04)
     - [15:0]
     - STARVE
     - RW
     - 256
     - cycles a due probe waits for an idle slot
   * - TRK_STARVE
     - [27:24]
     - ACQ_SHIFT
     - RW
     - 1
     - the probe period while the CS acquires is ``PERIOD >> ACQ_SHIFT``
   * - TRK_CODES (+0x08)
     - [7:0]
     - EARLY
     - RO
     - 0
     - early edge estimate E
   * - TRK_CODES
     - [15:8]
     - LATE
     - RO
     - 0
     - late edge estimate L
   * - TRK_CODES
     - [23:16]
     - LIVE
     - RO
     - 0
     - live strobe S, the same as ``STROBE.CODE``
   * - TRK_CODES
     - [24]
     - TRACKED
     - RO
     - 0
     - the live codes come from training or a set load
   * - TRK_PROBES (+0x0C)
     - [31:0]
     - COUNT
     - RO
     - 0
     - probes run, wrapping
   * - TRK_FAILS (+0x10)
     - [31:0]
     - COUNT
     - RO
     - 0
     - probes with no reading or a saturated one
   * - TRK_STARVED (+0x14)
     - [31:0]
     - COUNT
     - RO
     - 0
     - probes that took a burst boundary
   * - TRK_OFFSET (+0x18)
     - [15:0]
     - PENDING
     - RO
     - 0
     - pending predicted offset in taps, signed
   * - TRK_OFFSET
     - [24:16]
     - DRIFT
     - RO
     - 0
     - drift term R, signed taps
   * - TRK_LOOP (+0x1C)
     - [3:0]
     - POS_SHIFT
     - RW
     - 1
     - shift of the error into F
   * - TRK_LOOP
     - [8:4]
     - RATE_SHIFT
     - RW
     - 15
     - shift of ``e << 12`` into V, values below 12 act as 12
   * - TRK_LOOP
     - [15:12]
     - WIDTH_SHIFT
     - RW
     - 4
     - shift of the error into W
   * - TRK_LOOP
     - [31:16]
     - RATE
     - RO
     - 0
     - drift rate V, signed, in 2^-20 tap per cycle

Bits [11:9] of ``TRK_LOOP`` and bits [23:16] of ``TRK_STARVE``, which held
the retired ACQ_PROBES field, are reserved and read 0. The reset values of the
whole registers are 0x02080BB8 for ``TRK_CFG``, 0x01000100 for ``TRK_STARVE``
and 0x000040F1 for ``TRK_LOOP``.

The reset values are set for one device per channel at clk/2, with probes
at about 1.5% of channel time. With two devices per channel or at clk/4,
firmware doubles PERIOD for each doubling of the load and raises RATE_SHIFT
by one for each doubling.

Each CS also has an acquisition block at 0xC80 + 0x10 * cs. A read of
``TRK_REF`` or ``TRK_EST`` shows the
tracker's state in the first access cycle of the read.

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 8 10 40

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - TRK_ACQ (+0x0)
     - [4:0]
     - LEN
     - RW
     - 14
     - the rate window is 2^LEN cycles
   * - TRK_ACQ
     - [11:8]
     - POS_SHIFT
     - RW
     - 0
     - position gain while the CS acquires
   * - TRK_ACQ
     - [19:12]
     - THRESH
     - RW
     - 0x0C
     - error threshold, taps with 4 fraction bits (0x0C is 0.75 tap)
   * - TRK_ACQ
     - [23:20]
     - RUN
     - RW
     - 1
     - readings of one sign over THRESH in a row that start an
       acquisition, 0 disables the start
   * - TRK_ACQ
     - [27:24]
     - SETTLE
     - RW
     - 2
     - readings of an acquisition before its rate window opens
   * - TRK_REF (+0x4)
     - [11:0]
     - KREF_E
     - RO
     - 0
     - reference K of the early side, signed taps with 8 fraction bits,
       held to the range of the field (-8 to 2047/256 taps)
   * - TRK_REF
     - [27:16]
     - KREF_L
     - RO
     - 0
     - reference K of the late side, in the same format
   * - TRK_REF
     - [30]
     - OK_E
     - RO
     - 0
     - the early reference is taken
   * - TRK_REF
     - [31]
     - OK_L
     - RO
     - 0
     - the late reference is taken
   * - TRK_EST (+0x8)
     - [15:0]
     - OFFSET
     - RO
     - 0
     - offset of the centre estimate from the strobe, ``C - S = Pend + F``,
       in 1/256 tap, signed and saturated
   * - TRK_EST
     - [16]
     - ACQ
     - RO
     - 0
     - the CS is acquiring. A firmware write of the live codes sets it until
       the next training, set load or window measurement
   * - TRK_LIMIT (+0xC)
     - [11:0]
     - ACQ_STARVE
     - RW
     - 256
     - cycles a due probe waits for an idle slot while the CS acquires
   * - TRK_LIMIT
     - [19:16]
     - SLEEP_CAP
     - RW
     - 3
     - whole taps the rate may carry into F while the CS sleeps

The reset values of the whole registers are 0x0210C00E for ``TRK_ACQ`` and
0x00030100 for ``TRK_LIMIT``. Unlisted bits of the block read 0 and ignore
writes.

Probe allowance
~~~~~~~~~~~~~~~

``TRK_ALLOW`` of channel ``ch`` is at 0xCC0 + 0x4 * ch. The allowance of a
channel grows by SHARE / 4096 cycle in every clock cycle, and each tracker
probe is charged the channel time it takes. A read shows LEVEL as it stands
in the first access cycle of the read.

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 8 10 40

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - TRK_ALLOW
     - [7:0]
     - SHARE
     - RW
     - 77
     - allowance gained per cycle, in 2^-12 cycle. 77 gives 1.88% of
       channel time
   * - TRK_ALLOW
     - [31:16]
     - LEVEL
     - RO
     - 0
     - allowance held, in whole cycles

Bits [15:8] are reserved and read 0. The reset value of the whole register
is 0x0000004D.

Predictor registers
~~~~~~~~~~~~~~~~~~~

The tables are RAM. A reset does not clear them, they keep their contents
across a reset, and after power-up they are undefined until firmware loads
them. Cell 2 entry ``j`` is addressed by
``j = 8*RAIL + X[2:0]``.

.. list-table::
   :header-rows: 1
   :widths: 16 16 22 8 38

   * - Offset
     - Register
     - Bits
     - Access
     - Meaning
   * - 0x1000
     - PRED_CTRL
     - [0] EN
     - RW
     - predictor enabled, reset 0
   * - 0x1004
     - PRED_OUT
     - [15:0] VALUE, [25:16] CODE, [31] VALID
     - RO
     - last prediction from a sensor code, in Q7.8, and that code. VALID is
       set by the first prediction after reset
   * - 0x1200 + 4*i
     - CELL1[i], i = 0 to 127
     - [4:0] RAIL, [13:8] ARAIL
     - RW
     - cell 1
   * - 0x1400 + 4*j
     - CELL2[j], j = 0 to 255
     - [2:0] ARAIL
     - RW
     - cell 2
   * - 0x1800 + 16*k
     - SEG_C0[k], k = 0 to 63
     - [17:0]
     - RW
     - C0 of segment ``k``
   * - 0x1804 + 16*k
     - SEG_C1[k]
     - [17:0]
     - RW
     - C1
   * - 0x1808 + 16*k
     - SEG_C2[k]
     - [17:0]
     - RW
     - C2
   * - 0x180C + 16*k
     - SEG_LG[k]
     - [3:0]
     - RW
     - LG, 0 to 10

Commit
~~~~~~

Writing 1 to ``COMMIT.CS[c]`` starts the commit of CS ``c`` as described in
the ordering section. When it ends, the pending bits clear. Before anything
is sent, the shadow values are checked, and the commit is refused when any of
these holds:

* ``LAT`` outside 3 to 16, ``WRAP_LG`` outside 4 to 7, or ``PAGE_LG``
  outside 7 to 15;
* ``D < 1`` in the CS# limit formula above, that is a CS# maximum too short
  for the worst-case CA, latency and tail plus one data period;
* ``TIMEOUT > D``, a timeout longer than the data time of a limit-sized
  burst, or ``TIMEOUT`` = 0;
* ``WAKE_PULSE >= CS_MAX``, because a wake pulse holds CS# low too.

The APB write to ``COMMIT`` is never answered with ``PSLVERR``. The commits
are taken one at a time, the lowest pending CS first. When a commit is taken
its shadow values are copied, and the copy is what gets checked and applied.
Shadow writes after that point need a further commit. The check does not wait
for a training, a drain or a sleep cycle. A commit written while the engine
is free is therefore refused, or passes to step 1 below, within 8 cycles of
the APB write, also during a sleep cycle. A commit pending behind another one
is taken only after that one has ended.

A write of 1 to ``COMMIT.CS[c]`` while that bit reads 1 adds no commit. Before
the commit has been taken, the write joins it, its ``SEND`` bit is added, and
the commit copies the shadow values as they stand when it is taken. Once the
commit has been taken, the write has no effect, its ``SEND`` bit included. A
write in the cycle in which the commit ends starts a new commit. Firmware that
changes the shadow values of a CS whose commit is pending therefore waits for
``COMMIT.CS[c]`` to read 0 and writes it again.

A refused commit sends nothing, leaves the active values unchanged and sets
``ERR.REFUSED[c]``. An accepted commit runs in this order, and its
``COMMIT.CS[c]`` bit reads 1 until the last step has ended:

1. wait until CS ``c`` has no training or verify running or queued and no
   sleep cycle is in progress (from ``pwr_req`` rising until ``pwr_ack``
   falls), and for a ratio switch until the CS is neither entering sleep nor
   waking;
2. stop new write chunks of the channel from starting their data, wait
   until every chunk whose data had started has entered its queue, then
   hold the channel and drain it, letting go of both holds and going back
   to step 1 if ``pwr_req`` rises before the drain ends;
3. if the commit enables a disabled CS that ``PWR_STATUS`` shows in state 2,
   wake it with the committed ``WAKE_PULSE`` and ``WAKE_TIME``, letting go of
   the hold and going back to step 1 if ``pwr_req`` rises before the power
   manager has started the wake;
4. send template 8 + c if ``COMMIT.SEND[c]`` was set;
5. apply the shadow values, in a cycle in which the channel is idle, the CS
   has no training or verify running or queued, and no sleep entry op has
   started (``pwr_ack`` is low and no CS is entering sleep);
6. run the ratio switch if the CS is enabled afterwards, ``CK_DIV`` changed,
   and its live codes are VALID and TRACKED or the set of the new ratio is
   VALID. Otherwise, if the commit enables the CS and its live codes are
   VALID and TRACKED, have the power manager apply the pending predicted
   offset and run a short verify, with a training if it fails, exactly as at
   a wake. A verify that the power manager has not started when ``pwr_req``
   rises is left out, because the entry puts the CS to sleep and the wake
   verifies it;
7. release the hold.

Codes written by firmware are not verified at an enable, because they carry
no edge estimates and are taken as they are until a measurement, a training
or a set load gives them some (see Loads and writes under Drift tracker).
Codes from a training, a set load or a measurement (TRACKED) are verified.

The commit wakes only a CS that it enables. A template sent for a CS that
stays disabled reaches its device as it is, so firmware sets
``COMMIT.SEND[c]`` for such a CS only while the device is awake.

Commits pending for both CS of one channel are taken one CS at a time, each
with its own drain. A commit of a CS with ``EN`` = 0 in the shadow disables
the CS, and later traffic to its region gets SLVERR.

Maintenance operations
~~~~~~~~~~~~~~~~~~~~~~

A write to ``MNT`` with ``BUSY`` clear starts one operation on the channel of
``MNT.CS`` and sets ``BUSY``. A register write sends the CA of ``MNT.TMPL``
and its register data. A wake drives the CS# pulse. ``BUSY`` clears when CS#
has risen at the end. A write while ``BUSY`` is set, with another KIND, or for
a CS that is enabled or has a commit pending, is ignored and answered with
``PSLVERR``. A write whose ``PSTRB`` is zero does
nothing.

An ``MNT`` register write leaves ``PWR_STATUS`` unchanged, also when it sends
a sleep template. Firmware that puts a device to sleep through ``MNT``
therefore wakes it through ``MNT`` before a commit enables the CS, because
the commit wakes only a CS in state 2.

Template table
~~~~~~~~~~~~~~

Sixteen entries of 128 bits, RW, reset to zero. Entry ``n`` is at
0x400 + 16*n, and word ``k`` of the entry (at +4*k) holds entry bits
[32k+31:32k]. Firmware must program every entry a configuration uses before
it enables a CS.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - [63:0]
     - CA
     - constant CA bits, beat 0 in [63:56]
   * - [67:64]
     - BEATS
     - CA beats, 2 to 8, even
   * - [73:68]
     - LO_POS
     - CA bit of word address bit 0
   * - [78:74]
     - LO_W
     - number of word address bits placed at LO_POS
   * - [84:79]
     - HI_POS
     - CA bit of word address bit LO_W
   * - [89:85]
     - HI_W
     - number of word address bits placed at HI_POS
   * - [111:96]
     - REG_DATA
     - register-write data, first byte in [15:8]
   * - [112]
     - USE_LAT
     - a latency follows the CA phase
   * - [113]
     - DATA_WR
     - the controller drives data after the latency
   * - [114]
     - DATA_RD
     - the device returns data after the latency
   * - [115]
     - REG_WR
     - one register-data period follows the CA phase directly

Bits [95:90] and [127:116] are reserved. They are stored and read back and
have no effect. The sequencer takes the latency and the data direction from
the kind of op (reads, writes and pattern reads use the latency, a register
write sends one data period after the CA phase), so the four flag bits must
describe the entry's use as listed here. They are kept for firmware and for
the power manager. Entries 0 to 4 are the traffic and
pattern commands, 5 and 6 the deep power-down and hybrid-sleep entry
sequences, 7 is free, and 8 to 11 are the configuration sequences of global
CS 0 to 3. Entries 12 to 15 are free for firmware's own register writes.

Programming for the project's device model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller carries no vendor encoding. The device model uses a CA of six
beats (three periods): a command byte, the 32-bit word address MSB first, and
a zero byte. Its command bits are 7 read, 6 register space, 5 linear burst, 4
pattern read. The entries below are what the tests program (CA shown as the
beat-0 byte, the rest of the constant CA zero unless noted).

.. list-table::
   :header-rows: 1
   :widths: 18 12 10 10 10 40

   * - Entry
     - Command
     - BEATS
     - LO_POS
     - LO_W
     - Flags and data
   * - 0 RD
     - 0xA0
     - 6
     - 24
     - 27
     - USE_LAT, DATA_RD
   * - 1 WR
     - 0x20
     - 6
     - 24
     - 27
     - USE_LAT, DATA_WR
   * - 2 WRAP_RD
     - 0x80
     - 6
     - 24
     - 27
     - USE_LAT, DATA_RD
   * - 3 WRAP_WR
     - 0x00
     - 6
     - 24
     - 27
     - USE_LAT, DATA_WR
   * - 4 PAT_RD
     - 0xB0
     - 6
     - 24
     - 27
     - USE_LAT, DATA_RD
   * - 5 DPD
     - 0x60
     - 6
     - 0
     - 0
     - device register 1 (CA bit 24 set), REG_WR, REG_DATA 0x0001
   * - 6 HS
     - 0x60
     - 6
     - 0
     - 0
     - device register 1 (CA bit 24 set), REG_WR, REG_DATA 0x0002
   * - 8 + cs CFG
     - 0x60
     - 6
     - 0
     - 0
     - device register 0, REG_WR, REG_DATA as below

HI_POS and HI_W are zero in every entry. The device's configuration register
holds the latency count in [4:0], fixed latency in [5] and the wrap size in
[7:6] (0: 16, 1: 32, 2: 64, 3: 128 bytes). It powers up at latency 6, fixed,
32 bytes, which matches the reset value of ``CFG``. Register 1 enters deep
power-down (1) or hybrid sleep (2) when CS# rises.

Results of the protocol models
------------------------------

The ordering rules above were model-checked in Murphi before the scheduler
and the XIP buffer were written. Three findings shaped this specification and
the architecture note:

* Invalidating XIP lines when the AW is accepted lets a fill that wins the
  enqueue arbitration ahead of the write reach a fresh line with old data.
  Invalidation happens at the write chunk's enqueue, as stated above.
* A chained read that ignores the dependency matrix returns data from before
  an older overlapping write. Chaining requires an empty dependency row.
* A queue entry enqueued in the cycle in which an older entry leaves must not
  depend on it. Otherwise it waits for the younger entry that reuses the slot,
  and the channel hangs.

The maintenance slot shared by the power manager, the commit, training,
``MNT`` and tracker probes was model-checked after its RTL, for one channel
with two CS. It found no fault in the design. Two firmware rules that the
model needs are stated above: an ``MNT`` register write leaves
``PWR_STATUS`` unchanged, so a device put to sleep through ``MNT`` is woken
through ``MNT`` before its enable, and ``COMMIT.SEND`` for a CS that stays
disabled needs an awake device. A draining commit that kept its hold through
``pwr_req`` and applied only after the sleep cycle deadlocks against the
entry, which waits for that hold, so the commit lets go of it (see Commit).

The ordering models, their sizes and what they leave out are described in
the verification plan, and the maintenance-slot model in the model notes
(Maintenance-slot protocol model).
