Elsinore-PSRAMC microarchitecture
=================================

The block turns AXI4 bursts from two ports into byte ranges, queues them per
channel, cuts them into pieces that respect the device's limits and runs each
piece as one CS# assertion driven by a firmware-programmed command template.
Everything runs on ``clk`` at 333 MHz. The reset is released through
``els_rst_sync``, and every unit sees the synchronized reset.

This note describes how the design is built. What is seen at the ports and
registers, and every number a test needs, is in the interface specification.
This landing builds the front end, both channels and the register block. The
training engine, drift tracker, predictor and power manager are specified
here only, in the sections marked so.

.. code-block:: text

   XIP AXI4 --> els_xip_port --> els_xip_buf --------+  fills, prefetch
                                      ^ invalidate    v
   SYS AXI4 --> els_sys_port ------------------> els_addr_dec --> els_chan 0 --> PHY 0
                ^ W words, R words, B                         --> els_chan 1 --> PHY 1
   APB4 -----> els_regs (els_regs_cs, els_regs_commit, els_tmpl) --> config, templates, MNT

   els_chan:  els_sched (queue, matrices, els_split) --> op --> els_seq --> PHY out
              els_wbuf --> els_wrp --> els_seq            PHY in --> els_rdp --> els_rbuf
                                                                         +--> XIP line
   not built: els_train, els_trk, els_pred, els_pwr

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 9 8 55 12

   * - Module
     - Prefix
     - Count
     - Job
     - State
   * - els_sys_port
     - sp\_
     - 1
     - system AXI4 slave: burst to byte range (els_sys_burst), same-ID
       holds, W packing and routing (els_sys_wpack), write chunk requests and
       B (els_sys_wreq), R merge with the local error path (els_sys_rmerge),
       register slices (els_sys_slice)
     - built
   * - els_xip
     - xp\_, xb\_
     - 1
     - wrapper of els_xip_port (AR, lookup, beat walk, R) and els_xip_buf
       (eight 64-byte lines, fills, prefetch, invalidation)
     - built
   * - els_addr_dec
     - ad\_
     - 1
     - three combinational region lookups (els_addr_dec_lookup), enqueue
       arbitration into both channel queues, invalidation strobe
     - built
   * - els_regs
     - rg\_, tt\_
     - 1
     - APB4 slave, per-CS shadow and active registers (els_regs_cs), commit
       and maintenance engine (els_regs_commit), template table (els_tmpl)
     - built
   * - els_chan
     - ch\_
     - 2
     - wrapper of the channel units and its datapath clock gate
     - built
   * - els_sched
     - sc\_, sl\_
     - 2
     - eight-entry queue, age and dependency matrices, read priority,
       chaining, maintenance slot, piece splitter (els_split)
     - built
   * - els_seq
     - sq\_
     - 2
     - template CA, latency count, data phase, CS# and CK, CS# limit cut
     - built
   * - els_rdp
     - rp\_
     - 2
     - RWDS-following capture, word assembly, steering, timeout,
       completions, pattern compare
     - built
   * - els_wrp
     - wp\_
     - 2
     - write-buffer prefetch, per-period bytes and masks
     - built
   * - els_wbuf, els_rbuf
     - wb\_, rb\_
     - 2 each
     - 128-word write and read FIFOs behind ``els_ram_1r1w``
     - built
   * - els_train
     - tr\_
     - 2
     - the four training steps and the short wake verify
     - specified
   * - els_trk
     - dt\_
     - 2
     - live codes per CS, idle-slot probes, edge loops
     - specified
   * - els_pred
     - pd\_
     - 1
     - piecewise second-order function generator
     - specified
   * - els_pwr
     - pm\_
     - 1
     - clock gates, sleep and wake, req/ack
     - specified

What passes between units
-------------------------

Every interface is a valid/ready handshake unless noted. Lookups are
combinational answers in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Interface
     - From, to
     - Content
   * - ``sp_arl_*``, ``sp_awl_*``, ``xp_xl_*``
     - port, decoder
     - address in, ``hit`` (a region matches), ``ok`` (its CS is enabled
       and valid) and ``cs`` out
   * - ``sp_rrq_*``
     - sys port, decoder
     - one read transaction: cs, start address, ``len`` (bytes minus one),
       ``wrap_lg``, ID
   * - ``sp_wrq_*``
     - sys port, decoder
     - one write chunk whose data is all in the write buffer: same fields
   * - ``xb_xrq_*``
     - XIP buffer, decoder
     - one fill or prefetch: cs, address, line index, prefetch flag.
       ``ad_xrq_drop`` refuses a prefetch that leaves its CS or meets a
       closed decoder
   * - ``ad_enq_*``
     - decoder, sched
     - one queue entry per channel: write, src, tag, local cs, device byte
       offset, len, wrap_lg
   * - ``ad_inv_*``
     - decoder, XIP buffer
     - address and length of a write chunk, valid in the cycle it enters
       its queue. Not a handshake
   * - ``sp_wb_*``
     - sys port, wbuf
     - packed 64-bit words and byte strobes, one channel at a time
   * - ``rb_*`` / ``sp_rb_pop``
     - rbuf, sys port
     - head word and its error flag, popped by the R merge
   * - ``rp_xw_*``
     - rdp, XIP buffer
     - fill word: line, word index, data, error. Never refused
   * - ``sc_op_*``
     - sched, seq
     - the op bus below
   * - ``sq_desc_*``, ``sq_rp_push``, ``sq_wp_push``
     - seq, rdp or wrp
     - descriptor of a started piece: kind, dest, tag, addr, len, first,
       last, reservation, wrap_lg, chain
   * - ``sq_rb_*``
     - seq, rdp
     - burst framing: start, read, first, CA periods, LAT, timeout, end,
       periods emitted
   * - ``rp_drained``, ``rp_ret_bytes``, ``rp_timeout``
     - rdp, seq
     - every emitted word returned, bytes taken this cycle, timeout
   * - ``sq_wp_take``, ``wp_data``, ``wp_mask``
     - seq, wrp
     - one data period of a write
   * - ``rp_cpl_*``
     - rdp, sched
     - one completion per read, pattern or skip op, in issue order:
       status and bytes received
   * - ``sc_rsv_*``, ``rb_free``
     - sched, rbuf
     - read buffer reservation in words
   * - ``rp_rel_*``
     - rdp, rbuf
     - words reserved for a piece but never pushed
   * - ``mt_*``
     - regs, sched
     - maintenance op (kind, cs, template). ``mt_done`` pulses once CS#
       has risen
   * - ``rg_hold``, ``ch_idle``
     - regs, decoder and chan
     - commit drain: hold the channel's sources, channel idle
   * - ``ch_tt_idx``, ``rg_tt_entry``
     - chan, regs
     - template read, entry one cycle after the index

Op bus
~~~~~~

An op is one CS# assertion, or a chained extension of the running one.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Width
     - Meaning
   * - kind
     - 3
     - OP_RD, OP_WR, OP_PAT, OP_REG, OP_WAKE, OP_SKIP
   * - chain
     - 1
     - extends the running burst
   * - cs
     - 1
     - local CS
   * - tmpl
     - 4
     - template entry
   * - addr
     - 28
     - device byte offset of the first byte
   * - len
     - 11
     - bytes minus one
   * - dest
     - 2
     - RBUF, XIP, CMP or NONE
   * - tag
     - 4
     - system ID or XIP line
   * - first, last
     - 1, 1
     - first and last piece of its entry
   * - rsv
     - 8
     - read buffer words reserved for the piece
   * - strobe, deskew
     - 8, 40
     - codes the PHY must hold while the op runs

``sq_op_ready`` for a chain op is high only while the running burst can still
take it, before its last data period. The sched may withdraw or change a
chain op in any cycle in which it was not accepted. ``OP_SKIP`` never reaches
the PHY: the rdp answers its span with error words, so the port still
receives every word of a failed transaction.

Queue entry
~~~~~~~~~~~

Each of the eight entries holds the request and its own progress, so the
splitter can cut it anywhere and resume it:

* valid, write, src (SYS, XIP_FILL, XIP_PF), tag, local cs;
* start offset, length and wrap_lg as enqueued, and whether the entry uses a
  device wrap command, fixed at enqueue from the CS's wrap mode;
* progress: next byte offset, bytes left and position in wrap order;
* issue state: issued pieces, first-piece flag, failed (a timeout skipped
  the rest), partial word owed to the next piece;
* an age row (which entries are older) and a dependency row (which older
  entries it must wait for), eight bits each.

Rows are written once, at enqueue, against the entries that stay in the
queue in that cycle. A leaving entry clears its column. The row of an entry
enqueued in the cycle in which an older entry leaves must not keep that
entry's bit, because the freed slot can be taken by a younger entry in the
next cycle and the stale bit would then wait for it. The scheduler model
found this case: its row check fails at once, and without that check the
channel deadlocks (see the verification plan).

A read depends on every older overlapping write. A write depends on every
older overlapping read. A read entry leaves when its last piece completes,
and a write entry when its last piece has been handed to the sequencer.

Template entry
~~~~~~~~~~~~~~

The 128-bit entry (``TF_*`` in ``els_defs.vh``):

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Use
   * - TF_CA
     - [63:0]
     - constant CA bits, beat 0 in [63:56]
   * - TF_BEATS
     - [67:64]
     - CA beats, even, 2 to 8
   * - TF_LO_POS, TF_LO_W
     - [73:68], [78:74]
     - low address field: word address bits ``[LO_W-1:0]`` at CA bit
       ``LO_POS`` upwards
   * - TF_HI_POS, TF_HI_W
     - [84:79], [89:85]
     - high field: the next ``HI_W`` address bits at ``HI_POS``
   * - TF_REG_DATA
     - [111:96]
     - register-write data, first byte in [15:8]
   * - TF_USE_LAT
     - 112
     - a latency follows the CA
   * - TF_DATA_WR, TF_DATA_RD
     - 113, 114
     - data direction after the latency
   * - TF_REG_WR
     - 115
     - one register-data period right after CA

The sequencer builds the CA vector in a stage of its own: two shifts of the
word address and an OR with the constant bits. The two fields let a device
with a split address (column bits apart from row bits) be served without a
vendor encoding.

Request flow
------------

System port
~~~~~~~~~~~

AW and AR are looked up in the cycle they are accepted. A FIXED burst, a miss
or a disabled CS is answered locally, in its place in the ID's order. A read
becomes one request. A write becomes one request per 512-byte-aligned chunk,
raised when the last word of the chunk has been pushed into the channel's
write buffer. B is queued when the last chunk has been accepted by the
decoder.

Same-ID order across channels is kept at the port: each ID tracks its
outstanding reads and writes and the channel they went to, and a request whose
ID is outstanding on the other channel waits. The R merge takes one whole
transaction at a time from one read buffer, so the two buffers never wait on
each other.

W beats are packed into 64-bit buffer words by address: a new word starts
whenever the address moves into another 8-byte word, so narrow beats share a
word. A wrap container of 16 bytes or more whose start is not word aligned
touches its first word twice. The read buffer uses the same packing, so one
rule counts words for both.

XIP port and buffer
~~~~~~~~~~~~~~~~~~~

The XIP port walks each burst beat by beat, cut into line segments, and hands
them to the buffer. A hit reads the line. A miss allocates a line, whose fill
owns it from then on, and requests a fill starting at the critical word
(start word aligned to 8 bytes, 64 bytes, ``wrap_lg`` 6). After a demand
access the buffer requests up to ``PF_DEPTH`` sequential prefetches of whole
lines that are not present, only when the channel queue has free entries.

Each line has a state (free, allocated, filling, valid), a stale flag and a
reader count. The invalidation strobe marks every overlapping line that is
not free as stale. A stale line is never hit, keeps serving the readers
already attached to it, and is freed after the last one, or when its fill
ends if it has none. Victims are chosen among valid lines with no readers.

Decoder
~~~~~~~

Per channel, the decoder picks one of system read, system write chunk and XIP
request per cycle, round robin, and passes it to that channel's queue. The
invalidation strobe is raised in the cycle a write chunk is accepted by its
queue, which is also the cycle its dependency row is written. A fill accepted
in an earlier cycle is therefore older than the write and its line is marked
stale, and a fill accepted later reads new data. ``rg_hold`` stops every
source of a channel during a commit. The power manager will close the XIP
prefetch and tracker sources with ``pm_close``.

Buffers and credits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Buffer
     - Size
     - Rule
   * - Channel queue
     - 8 entries
     - ``sc_free`` counts free entries. Writes enter only with all their
       data present
   * - Write buffer
     - 128 x 64 bits and strobes
     - the port pushes packed words while ``wb_ready`` is high. A write piece
       is capped at 128 buffer words of its aligned span
   * - Read buffer
     - 128 x 64 bits and error flag
     - a read piece issues only when the words it touches are reserved
       (``sc_rsv_words``). The rdp releases the words it did not push
   * - XIP lines
     - 8 x 64 bytes
     - a fill owns its line, so fill words are never refused

The read buffer keeps a free count in words, from which the scheduler's
reservations are taken. The reservation for a piece counts each buffer word the piece touches, including a
word that the previous piece of the same entry left partial. That previous
piece released the word unused, and the rdp carries the partial word over.
Counting in bytes would let an unaligned 1 KB piece need 129 words (design
review DR-04).

Splitting
---------

``els_split`` computes the next piece of an entry over a few cycles, one
add or compare per stage. A piece ends at the first of:

* the end of the entry;
* the next page boundary, ``2^PAGE_LG`` bytes;
* the CS# limit;
* 128 buffer words;
* the reserved read space (``rb_free``);
* the container end of a wrap entry that runs as linear pieces.

The CS# limit is counted in periods for the whole burst, chained pieces
included:

.. code-block:: text

   P = CS_MAX >> (1 + CK_DIV)
   D = P - (CA_PERIODS_MAX + 2*LAT + TAIL_PERIODS)
   bytes per burst <= 2*D, counted from the burst's even start

``CA_PERIODS_MAX`` is 4 and ``TAIL_PERIODS`` is 1. The bound assumes the
worst latency, so a piece always fits. ``sl_cs_room`` carries the periods left
in the running burst to the next chained piece. A device wrap command is
issued whole when it fits, and otherwise split and resumed with another wrap
command at the next address in wrap order, which continues the same device
sequence.

Chaining
~~~~~~~~

A chain op is built for the next entry of the running direction, in queue
order, when it has the same CS, starts at the burst's end on an even byte, has
an empty dependency row (for a write this includes every older overlapping
read), neither it nor the running op uses a wrap command, and the split rules
still hold with ``sl_cs_room``. The op is offered before the last data period
of the running piece, which is what keeps sequential 128-byte reads above the
bandwidth target: an unchained 128-byte read spends about 20 of its 84 periods
on CA, latency and tail.

Issue order
~~~~~~~~~~~

Reads issue in queue order among reads and writes among writes. When both
are ready the oldest read goes first, unless the oldest write has waited more
than ``WR_AGE*16`` cycles or the queue holds at least ``WMARK`` writes. A read
blocked by its dependency row lets the writes go, which promotes the write it
waits for. A new read burst that is not chained starts only when every read
piece of earlier bursts has completed, so completions arrive in issue order.
The maintenance slot is taken between bursts when the queue grants it.

Sequencer
---------

The sequencer runs one burst at a time and emits one period every 2 or 4
cycles. It reads the op's template entry, which arrives one cycle after its
index, applies the op's codes and ``ck_div`` while both CS# are high and ``rp_drained`` is
set, drops CS# one cycle before the first period, and then:

1. emits ``BEATS/2`` CA periods;
2. counts the latency: ``2*LAT`` in fixed mode, and in variable mode ``LAT``,
   extended to ``2*LAT`` when a CA period returned RWDS high before the first
   count ended;
3. emits data periods: writes take bytes and masks from the wrp from the
   first period after the latency, reads run until the rdp has every byte,
   the CS# limit cut or the timeout;
4. raises CS# and holds both CS# high for ``HMIN`` cycles.

The period counter of the burst is compared against ``P - TAIL_PERIODS`` every
period. A read still missing bytes at that point is cut, and the rdp reports
``CPL_CUT`` with the bytes it received. A register write emits one data period
after CA. A wake holds CS# low for ``WAKE_PULSE`` cycles without CK.

Read path
---------

The rdp counts returned words. For each read it knows the CA periods and
``LAT`` from ``sq_rb_*``. Words before index ``CA + LAT`` are ignored and the
RWDS level before the window is taken as 0. From there each RWDS level change
delivers one byte, comparing beat 0 with the previous word's beat 1. A pause
delivers nothing. Bytes are placed into a 64-bit word at their address
offset, and the word is pushed when the next byte falls into another word or
the piece marked last ends. A piece that ends mid-word keeps the partial word
for the next piece of its entry. An odd first byte and the byte past an odd
end are dropped.

The timeout counter counts returned words without an RWDS change from word
``CA + 2*LAT``, the latest point data could start, and restarts on every
change. It is not cleared for a piece with ``first`` = 0, so a silent device
is caught across CS# limit cuts. On timeout the rdp pushes error words for the
rest of the piece and completes it with ``CPL_TIMEOUT``. The sched marks the
entry failed and issues its remaining pieces as ``OP_SKIP``. The sequencer
uses ``CH.RX_DELAY`` only to know when the last word of a burst is back.

Destinations are the read buffer, the XIP line of the op's tag (word index
from the address) and the pattern comparator. The comparator checks byte
``i`` of the op against pattern byte ``i mod 16`` and reports an eight-bit
per-DQ fail vector with the completion.

Write path
~~~~~~~~~~

The wrp prefetches the head words of the write buffer so that every data
period finds its two bytes ready, masks the bytes outside the piece and the
bytes whose strobe is low, and pops a word when its last byte has been taken.

Registers and commit
--------------------

``els_regs_cs`` holds the shadow and active copies of each CS's
configuration and its live codes. ``els_regs_commit`` runs one commit at a
time per channel: raise ``rg_hold``, wait for ``ch_idle``, check the shadow
values (refuse on a bad LAT, WRAP_LG, PAGE_LG, a CS# maximum with ``D < 1`` or
a timeout above ``D``), send template ``8 + cs`` through the maintenance slot
when SEND was set, copy shadow to active and drop ``rg_hold``. Doing the whole
commit as one step keeps acknowledged posted writes and the device's own
configuration in step with the controller's (design review DR-15). The
template table is a flop array read by each channel with a one-cycle latency.

Model-checking decisions
------------------------

The queue, the matrices, chaining and the XIP line states were model-checked
in Murphi before their RTL. Decisions taken while writing the models:

* The fill request, the write chunk and the invalidation meet at one point,
  the decoder's enqueue. The XIP line model treats enqueue and invalidation
  as one atomic step, so the RTL raises ``ad_inv_valid`` in exactly the
  cycle the chunk's ``ad_enq_valid`` and ``ch_enq_ready`` are both high.
* A stale line with no readers is freed at once if it is valid, and when its
  fill lands otherwise. A fill word for a line that is not filling is an
  error, so a line is never reallocated while a fill is owed to it.
* An entry's rows are built against the entries that stay in the queue that
  cycle (above). The alternative, clearing a slot's column again when the slot
  is reused, works too, but the RTL must do one of the two.
* A chained piece is offered in a cycle in which the running piece still has
  at least one data period to emit. A new entry is visible to issue and
  chaining from the cycle after its enqueue. No other bypass is assumed.
* A write that depends on an older read waits for that read's completion,
  not only its issue, which costs one return delay but needs no extra state.

Not built yet
-------------

The rest of this note is the specification of the units of later landings.
Their register regions are reserved and read zero.

Training
~~~~~~~~

The training engine takes its channel between bursts through the
maintenance slot. Queued traffic waits and resumes afterwards. Every read is a
pattern read (``OP_PAT``, template 4, destination CMP), so no user data is
touched.

1. Taps per CK. At clk/2, with every deskew code at 16, sweep the strobe over
   pattern reads in steps of 4, then 1, and find two successive beat
   boundaries of the same polarity that lie wholly inside the range. Taps per
   CK is twice their distance, and the clk/4 value is twice the clk/2 value.
2. Round trip. The cycles from the period that ends the latency to the first
   returned RWDS change give the receive delay, which is written to
   ``CH.RX_DELAY``.
3. Strobe. A coarse sweep at a step derived from taps per CK, then step-1
   searches at both edges. The per-DQ fail vector gives every DQ its own
   early and late edge in the same sweep. A window that touches code 0 or
   255 is a failure and is never centred.
4. Deskew. The strobe is set 16 taps past the centre of the common eye and
   each DQ gets deskew ``16 + common centre - own centre``. All eight codes
   are swept together around each DQ's edges to confirm its centre to one
   tap. A DQ that needs more than the deskew range fails (DR-06).

Results go to the live codes and to the stored set of that device and
frequency point, together with the sensor code at training time. A full
training takes at most 220 pattern reads of about 100 cycles at 166 MHz.

Drift tracker
~~~~~~~~~~~~~

Each channel keeps per CS an early-edge and a late-edge estimate and the live
strobe code, which follows their midpoint. One probe runs at a time, in an
idle slot (queue empty, no burst). A probe is a pattern read at one edge
estimate, alternating early and late, with CS# low for CA, latency and one
data period only. Each edge has its own up/down loop: a pass moves the
estimate one tap outward and a fail one tap inward, so a failing probe is
normal. The live code moves by at most one tap per update, only between
bursts. A tracker error is raised when the tracked eye narrows below a
programmed minimum (DR-11).

Codes change only while both CS# are high and every emitted period's word
has returned. A probe keeps its codes until its own word has returned, so its
data is never captured with the next code (DR-17). A probe therefore holds the
channel for its CS# time plus the receive delay, at most 44 cycles at fixed
latency 6 and clk/2. The default probe period is 2,400 cycles per device,
which keeps probes at 1.8% of channel time and updates each edge about every
4,800 cycles against a drift of one tap per 5,000. A period of 2,200 cycles
would sit at exactly 2.0% with no margin (DR-33). A probe that finds no idle
slot within a programmed starvation time takes the next burst boundary and is
counted.

The tracker region (0xC00) will hold per device the probe period, the
starvation time, the minimum eye width and the automatic-retrain enable, and
read-only early, late and live codes and event counters.

Drift predictor
~~~~~~~~~~~~~~~

The predictor follows *Numerical Function Generators Using Edge-Valued Binary
Decision Diagrams*, sections III and IV. It maps the 10-bit sensor code ``X``
to a signed tap offset in Q7.8 (16 bits, two's complement, 8 fraction bits).

* Segmentation: up to 64 power-of-two-wide segments of the code range,
  computed offline by firmware or the testbench and loaded as tables.
* Index encoder, a two-cell LUT cascade with an adder (EV form). Cell 1 takes
  ``X[9:3]`` (128 entries) and gives a 5-bit rail and a 6-bit arail. Cell 2
  takes ``{rail, X[2:0]}`` (256 entries) and gives a 3-bit arail. The segment
  index is the sum of the two arails. Every dyadic split of an 8-code block
  is one of 26 patterns, so 5 rail bits suffice.
* Per segment: ``lgw`` (log2 of its width, 0 to 10), and coefficients C2,
  C1 and C0, each 18-bit signed, with 24, 16 and 8 fraction bits.
* ``d = X - S`` is formed by masking: ``d = X & ((1 << lgw) - 1)``, since a
  segment starts on a multiple of its width. No subtractor.
* Evaluation in Horner form, with at most one 18x18 multiply per stage:
  ``t = ((C2 * d) >>> 8) + C1`` saturated to 18 bits, then
  ``y = ((t * d) >>> 8) + C0`` saturated to Q7.8. The shifts are arithmetic
  (floor). The NumPy reference uses the same integer steps and is compared
  within 1 ULP.
* Cells and coefficients are written through APB while the predictor is
  disabled. An access to the tables while it is enabled answers PSLVERR.

Every live code and every stored set keeps the sensor code it was aligned
at, not the prediction. When the predictor is enabled or a table is loaded,
the reference prediction of each is recomputed from that code before any
offset is applied, so enabling the predictor never moves a trained strobe
(DR-18). Each new prediction then gives every device a pending offset, the new
prediction minus the reference, which the tracker applies one tap per burst
boundary during traffic and all at once at wake.

The predictor region (0x1000) will hold the enable and status word, cell 1,
cell 2 and the segment table.

Power management
~~~~~~~~~~~~~~~~

* Clock gates (``els_clk_gate``) cover each channel's datapath, the XIP line
  store and the predictor pipeline. An enable rises one cycle before its
  datapath is needed and falls after an idle hold of 16 cycles by default.
  Queues, handshakes, timers and registers stay on the free clock.
* Built in this landing: the channel's datapath gate (read path, write path
  and the RAM side of both buffers). Its enable is high while the queue holds
  an entry, an op runs, returned words are outstanding, a buffer holds data
  or is pushed or popped, or a maintenance op waits, and for 16 cycles after.
  The channel checker asserts the first three of these.
* ``pwr_req`` rising: AWREADY falls at once. ARREADY falls only once every
  accepted write has all its W data, so a master that sends W after a read
  can finish (DR-16). W, R and B keep flowing. The decoder closes to prefetch
  and tracker requests, the queues drain, each enabled device gets the deep
  power-down or hybrid-sleep template chosen in a register, and ``pwr_ack``
  rises. From the start of an entry sequence to the end of the wake time the
  channel refuses every op to that CS.
* ``pwr_req`` falling: each device gets its wake pulse and wake time, its
  codes are set to the live code plus the predicted change since sleep, and
  the training engine runs the short verify: centre, early and late reads,
  then a binary search over 8 taps on a failing side, at most 9 reads
  (DR-13). If that fails, a full training runs and a status bit is set.
  Then ``pwr_ack`` falls and the ports accept again.
* A CK-ratio switch is handled like a wake: the new point's stored set is
  loaded with the device's drift term and verified before traffic (DR-08).
* After reset every CS is treated as possibly asleep, and enabling a CS sends
  the wake pulse and waits the full wake time first (DR-14).

Stored training sets (0x800) will hold per device and frequency point the
strobe and deskew codes, a valid bit, the sensor code at alignment and the
drift term, readable and writable so firmware can restore them.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Plan
   * - 333 MHz at the ASAP7 slow corner
     - one 32-bit add or one 18x18 multiply per stage, hazards computed at
       enqueue, APB read data registered
   * - Full training, 40,000 cycles
     - at most 220 pattern reads of about 100 cycles
   * - Re-lock after deep power-down, 4,000 cycles
     - at most 9 pattern reads per device
   * - Strobe within 2 taps, probes at most 2%
     - one probe every 2,400 cycles at about 44 cycles
   * - Sequential 128-byte reads at least 80% of raw bandwidth
     - chaining up to the page boundary, near 95% at a 1 KB page
   * - Sparse reads, clock enables low 95%
     - about 100 active cycles per read plus about 50 per probe
