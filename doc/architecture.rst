Elsinore-PSRAMC microarchitecture
=================================

The block turns AXI4 bursts from two ports into byte ranges, queues them per
channel, cuts them into pieces that respect the device's limits and runs each
piece as one CS# assertion driven by a firmware-programmed command template.
Each channel trains, tracks and verifies the read codes of its two devices,
and a power manager answers the SoC sleep handshake. Everything runs on
``clk`` at 333 MHz. The reset is released through ``els_rst_sync``, and every
unit sees the synchronized reset.

This note describes how the design is built. What is seen at the ports and
registers, and every number a test needs, is in the interface specification.

.. code-block:: text

   XIP AXI4 --> els_xip_port --> els_xip_buf --------+  fills, prefetch
                                      ^ invalidate    v
   SYS AXI4 --> els_sys_port ------------------> els_addr_dec --> els_chan 0 --> PHY 0
                ^ W words, R words, B                         --> els_chan 1 --> PHY 1
   APB4 -----> els_regs (els_regs_apb, els_regs_glb, els_regs_cs, els_regs_commit, els_regs_tab)
   temp_code --> els_pred ------------------------------------> prediction to both trackers
   pwr_req ----> els_pwr -----> closes, holds and blocks, sleep and wake ops per channel

   els_chan:  els_sched (els_sched_table, els_sched_issue, els_split) --> op --> els_seq --> PHY out
              els_wbuf --> els_wrp --> els_seq            PHY in --> els_rdp --> els_rbuf
                                                                         +--> XIP line
              els_mnt_arb (els_mnt_allow) <-- els_pwr ops, els_train, MNT, els_trk probes
              els_train (els_train_meas, els_train_window, els_train_load)
                 els_train_meas: els_train_sweep, els_train_verify, els_train_read
              els_trk (els_trk_ladder, els_trk_reading, els_trk_cs x2 with els_trk_loop)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 8 64

   * - Module
     - Prefix
     - Count
     - Job
   * - els_sys_port
     - sp\_
     - 1
     - system AXI4 slave: burst to byte range (els_sys_burst), same-ID
       holds, W packing and routing (els_sys_wpack), write chunk requests and
       B (els_sys_wreq), R merge with the local error path (els_sys_rmerge),
       register slices (els_sys_slice)
   * - els_xip
     - xp\_, xb\_
     - 1
     - wrapper of els_xip_port (AR, lookup, beat walk, R) and els_xip_buf
       (eight 64-byte lines, fills, prefetch, invalidation, line store
       clock gate)
   * - els_addr_dec
     - ad\_
     - 1
     - three combinational region lookups (els_addr_dec_lookup), enqueue
       arbitration into both channel queues, invalidation strobe
   * - els_regs
     - rg\_, tt\_
     - 1
     - APB4 wait states and PSLVERR (els_regs_apb), single registers of the
       global page and the predictor (els_regs_glb), per-CS shadow and active
       registers (els_regs_cs), commit and maintenance engine
       (els_regs_commit), table regions (els_regs_tab: template table
       els_tmpl, stored training sets els_tset, tracker region els_regs_trk
       with the tracker settings, limits and state and the probe
       allowances)
   * - els_pred
     - pd\_
     - 1
     - drift predictor: segment index encoder (els_pred_sie), segment table
       and evaluator (els_pred_eval), request arbitration, pipeline clock gate
   * - els_pwr
     - pm\_
     - 1
     - SoC handshake, port closing and channel holds, one power state per CS
       (els_pwr_cs), sleep and wake ops, wake verify turns
   * - els_chan
     - ch\_
     - 2
     - wrapper of the channel units and its datapath clock gate
   * - els_sched
     - sc\_, sl\_
     - 2
     - wrapper of the entry table (els_sched_table) and the issue side
       (els_sched_issue, with the piece splitter els_split)
   * - els_mnt_arb
     - ma\_
     - 2
     - the channel's maintenance slot, shared by power manager, training,
       MNT and tracker probes, with the probe allowance and the probe's
       CS# limit (els_mnt_allow)
   * - els_seq
     - sq\_
     - 2
     - template CA, latency count, data phase, CS# and CK, CS# limit cut
   * - els_rdp
     - rp\_
     - 2
     - RWDS-following capture, word assembly, steering, timeout,
       completions, pattern compare
   * - els_wrp
     - wp\_
     - 2
     - write-buffer prefetch, per-period bytes and masks
   * - els_wbuf, els_rbuf
     - wb\_, rb\_
     - 2 each
     - 128-word write and read FIFOs behind ``els_ram_1r1w``, both run by
       ``els_fifo_ctrl``
   * - els_train
     - tr\_
     - 2
     - request queue and jobs (training, ratio switch, wake verify, window
       measurement after a firmware write of the codes). The
       measurement side (els_train_meas) holds the sweeps (els_train_sweep,
       taps per CK in els_train_ck, step-1 edge searches in els_train_edge,
       confirming-sweep sides in els_train_side), the short verify
       (els_train_verify) and the pattern reads with the round trip
       (els_train_read). The window measurement of step 5, also run at the
       live codes, is els_train_window, and the tracker loads and
       stored-set writes are els_train_load
   * - els_trk
     - dt\_
     - 2
     - probe selection, ladder (els_trk_ladder), reading (els_trk_reading)
       and reference requests of the channel, with the state of each CS
       (els_trk_cs): live codes, loop offset F, drift term, predicted
       offset, the apply of the whole estimate, the sleep cap, probe timer
       and counters. Each CS has its eye estimate, references, loop and
       acquisition in els_trk_loop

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
     - packed 64-bit words and byte strobes, one channel at a time.
       ``sp_wb_load`` marks the cycle a word for a channel enters the
       packing register, a cycle before it can be pushed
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
     - regs, arbiter
     - MNT op (kind, cs, template). ``mt_done`` pulses once CS# has risen
   * - ``pm_op_*``, ``tr_op_*``, ``dt_op_*``
     - power manager, training, tracker to arbiter
     - one maintenance request each: a register-write or wake op, or a
       pattern read with its own codes (``tr_op_short`` for an 8-byte verify
       or window read). Pattern results come back on ``tr_res_*`` and
       ``dt_res_*``, with the per-DQ match counts of ``rp_cmp_pass``
   * - ``ma_*``
     - arbiter, sched
     - the granted maintenance op, taken between bursts. ``ma_hold`` holds
       new traffic while a probe waits for the sequencer to go idle. Not a
       handshake
   * - ``ma_cs_max``
     - arbiter, seq
     - the CS# limit of each CS, with the probe's own limit while a tracker
       probe runs
   * - ``sq_idle``, ``sq_burst_open``
     - seq, arbiter and sched
     - no burst running and every word back, and the running burst can
       still take a chained piece
   * - ``pd_valid``, ``pd_src``, ``pd_ch``, ``pd_tag``, ``pd_value``
     - predictor, trackers
     - one broadcast per evaluation: a sensor prediction, or the answer to
       the reference request of channel ``pd_ch``, CS ``pd_tag``
   * - ``dt_pd_req``, ``dt_pd_code``
     - tracker, predictor
     - reference request for one sensor code
   * - ``pm_close``, ``pm_hold``, ``pm_block``
     - power manager, ports, decoder, channels
     - ports and prefetch closed, channel traffic held, every op to a CS
       held back
   * - ``tr_ts_*``, ``ts_rdata``
     - training, stored sets
     - whole-set write, and a registered read of one of the channel's four
       sets, one cycle after its index (``tr_ts_ridx``)
   * - ``tr_ld_*``, ``tr_apply``
     - training, tracker
     - a one-cycle load of live codes, alignment code, drift term,
       fraction, width and references, or of a verify move
       (``tr_ld_shift`` with ``tr_ld_move``), and the request to apply the
       whole estimate. Not a handshake
   * - ``dt_frac``, ``dt_width``, ``dt_kref_*``
     - tracker, training
     - the tracker's view of the eye for a stored-set write-back. The
       taken flags also choose between a verify and a window measurement,
       and W tells whether a firmware write can be measured
   * - ``rg_code_we``, ``rg_code_valid``
     - regs, tracker and training
     - a firmware write of the live codes of a CS and the VALID it writes.
       Not a handshake
   * - ``dt_offset``, ``dt_acq``, ``dt_kref_*``, ``ma_allow_level``
     - tracker and arbiter, regs
     - state read through ``TRK_EST``, ``TRK_REF`` and ``TRK_ALLOW``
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
     - codes of a pattern read, which the PHY holds while it runs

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
A flush marks every line stale at once. It comes from a commit that moves the
address map, and from the power manager (``pm_xip_flush``) in the cycle after
a sleep entry starts with any CS going to deep power-down. The XIP port is
idle then, so every line is freed at the next edge.

The port returns beats through the R register and a one-beat skid register
behind it. The buffer's ready is the skid register's empty flag, so
``xip_rready`` drives only those two registers and never the line states.
A beat that leaves the buffer while R is stalled waits in the skid register,
and R keeps one beat per cycle with no added latency.

Decoder
~~~~~~~

Per channel, the decoder picks one of system read, system write chunk and XIP
request per cycle, round robin, and passes it to that channel's queue. The
invalidation strobe is raised in the cycle a write chunk is accepted by its
queue, which is also the cycle its dependency row is written. A fill accepted
in an earlier cycle is therefore older than the write and its line is marked
stale, and a fill accepted later reads new data. ``rg_hold`` stops every
source of a channel during a commit. From the start of a sleep cycle
``pm_close`` stops new prefetches in the XIP buffer and makes the decoder
drop any that is offered, and the trackers treat it as a block of every CS.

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
reservations are taken. The reservation for a piece counts each buffer word
the piece touches, including a word that the previous piece of the same
entry left partial. That previous piece released the word unused, and the
rdp carries the partial word over. Counting in bytes would let an unaligned
1 KB piece need 129 words (design review DR-04).

Both buffers share ``els_fifo_ctrl`` for pointers, counts and the head
stage. The output register of the RAM is the head stage, so a RAM read is
issued only when that stage is empty or being popped. The control keeps two
counts: ``fc_count_q`` holds every word in the buffer, head stage included,
and sets full and empty, while a second count holds the words still in the
RAM and decides the next read. A push is taken only when not full and a pop
only with the head stage valid, so neither handshake can overflow or
underflow the buffer. The read buffer adds its reservation counts around
this control.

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
Between bursts a maintenance request goes ahead of both directions.

Scheduler modules
~~~~~~~~~~~~~~~~~

``els_sched`` only wires two modules together. ``els_sched_table`` owns the
entries, and ``els_sched_issue`` owns everything from the pick to the op
register, with ``els_split`` inside it.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Module
     - Stage
     - Work
   * - els_sched_table
     - enqueue 1
     - take the decoder's entry into a free slot
   * - els_sched_table
     - enqueue 2
     - byte range, wrap container and command kind, hazards against the
       entries that stay, age and dependency rows written
   * - els_sched_table
     - ready
     - registered ready bits. Only the oldest pending read and the oldest
       pending write can be ready
   * - els_sched_issue
     - pick
     - maintenance first between bursts, then reads unless writes have
       priority. An open burst takes only a chained piece of its own
       direction
   * - els_sched_issue
     - fetch
     - fields and progress of the picked entry, chain conditions
   * - els_sched_issue
     - split
     - ``els_split``, a few cycles, one add or compare per stage
   * - els_sched_issue
     - op register
     - the op with its reservation, offered to the sequencer

One piece is in flight from pick to issue, and the pick skips the cycle after
an issue or a rewind, so the registered ready bits and the entry fields never
lag the queue state. A completion that changes an entry drops any piece
computed from the old state. A completion FIFO of eight records (read, skip
and pattern ops in issue order) matches each completion to its entry.

``sc_hold`` (commit, sleep, training or a waiting probe) and ``sc_block`` (one CS) are taken
through a flop and act one cycle after they rise. A held or blocked CS keeps
its entries, and the entries of its direction behind them wait with them. An
op already offered to the sequencer stays, because the handshake does not
allow it back. An op not yet offered gives way to a chain candidate, a
maintenance request or a rewind. The per-CS burst limit of a configuration
that a commit would refuse still allows one data period, so the queue never
stalls on it.

Sequencer
---------

The sequencer runs one burst at a time and emits one period every 2 or 4
cycles. It reads the op's template entry, which arrives one cycle after its
index, applies ``ck_div`` of the op's CS while both CS# are high and ``rp_drained`` is
set, drops CS# one cycle before the first period, and then:

1. emits ``BEATS/2`` CA periods;
2. counts the latency: ``2*LAT`` in fixed mode, and in variable mode ``LAT``,
   extended to ``2*LAT`` when a CA period returned RWDS high before the first
   count ended;
3. emits data periods: writes take bytes and masks from the wrp from the
   first period after the latency, reads run until the rdp has every byte,
   the CS# limit cut or the timeout;
4. raises CS# and holds both CS# high for ``HMIN`` cycles of that CS.

A resume burst whose first missing byte lies within ``G`` bytes of the page
end starts ``G`` bytes before it (the lead). The sequencer measures the
receive delay ``R`` on every burst, from its first ``ck_en`` to its first
``rx_valid`` (``sq_rx_dly_q``), and takes ``G = 2*ceil((R + 3)/K) + 2`` as
a shift and an OR, in the template cycle after it takes the op. That is two
bytes for every period in flight before a returned word reaches the period
decision, and one word more, so a device that pauses right after the first
data beat leaves room for every period and the burst clocks through the pause
back to back. The CA then carries the lead's word, the burst's owed bytes and
page room count the lead, and ``sq_rb_drop`` tells the rdp how many bytes to
drop ahead of the piece. A resume after a resume that got no byte of its piece
(``rp_resume_empty``) takes no lead, so a lead that the CS# limit cannot carry
does not repeat.

A resume burst keeps a page room count: the page bytes left if every word in
flight brings two. Once that room is spent it holds, leaving period slots
empty with CS# low while the count of words in flight (``sq_out_q``) or the
return flag of the cycle before is set, and emits again when returned pause
words give room back. When the room leaves only the owed last byte of the
page, it emits one period that reads that byte and the next page's first byte
at once, since no word in flight can move the device past it. The hold and
that period are decided from registered counts, so the period decision gains
no adder.

A pattern read runs with the codes it brings, applied when the sequencer
takes it. Every other burst takes the live codes of its CS from the trackers
in the cycle the CA is placed, two cycles before CS# falls, and again in each
cycle CS# waits. CS# stays high while the codes differ from those taken in
the cycle before, or while the tracker flags a change of that CS that is
decided but not yet in its live codes (``dt_moving``). The flag covers a
firmware write in the tracker's input register, a load in the training
engine's load stage or the tracker's input register, and an apply in the
tracker's four-stage pipeline. The burst therefore starts with the codes its
CS has in the cycle before CS# falls, counting every change decided by then.
A tracker loop move never falls in the placement cycle, since a boundary, a
probe result and an idle slot all come earlier. A code that moved while the
op waited in the scheduler therefore goes out with this burst, and the PHY
sees one tap per tracker update.

Before each period the sequencer checks that the CS# low time with one more
period, plus one cycle, stays within the CS# limit of the CS. A held period
counts as one. A read still
missing bytes when the next period would pass the limit is cut, and the rdp
reports ``CPL_CUT`` with the bytes it received. The limit comes from the
arbiter (``ma_cs_max``), which passes ``CS_MAX`` through and puts the probe's
own limit in its place while a tracker probe runs. A register write emits one
data period after CA. A wake holds CS# low for ``WAKE_PULSE`` cycles without
CK.

The sequencer reports ``sq_idle`` when no burst runs and every word is back,
and ``sq_burst_open`` while the running burst can still take a chained piece.
The scheduler and the arbiter use them to place a tracker probe at a burst
boundary.

Read path
---------

The rdp counts returned words. For each read it knows the CA periods and
``LAT`` from ``sq_rb_*``. Words before index ``CA + LAT`` are ignored and the
RWDS level before the window is taken as 0. From there each RWDS level change
delivers one byte, comparing beat 0 with the previous word's beat 1. A pause
delivers nothing. Bytes are placed into a 64-bit word at their address
offset, and the word is pushed when the next byte falls into another word or
the piece marked last ends. A piece that ends mid-word keeps the partial word
for the next piece of its entry. The bytes ahead of the first piece
(``sq_rb_drop``: the lead of a resume, or an odd first byte) and the byte past
an odd end are dropped.

The timeout counter counts returned words that bring no byte, from the end of
the latency the sequencer used (word ``CA + LAT`` in variable mode without a
collision, ``CA + 2*LAT`` otherwise), and restarts on every word that brings a
byte of the piece (design review DR-21). A word of dropped bytes alone leaves
it as it is, so a lead never brings a resume nearer its timeout. The resume of a piece that was
cut (``first`` = 0) takes over the count it had at the cut, so a silent device
is caught across CS# limit cuts. On timeout the rdp pushes error words for the
rest of the piece and completes it with ``CPL_TIMEOUT``. The sched marks the
entry failed and issues its remaining pieces as ``OP_SKIP``. No unit reads
``CH.RX_DELAY``, because the sequencer learns that the last word of a burst
is back from ``rp_drained`` and measures the receive delay for a lead itself.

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

``els_regs_cs`` holds the shadow and active copies of each CS's configuration,
and the live codes are read from the trackers. ``els_regs_commit`` takes one
commit at a time and checks its shadow values first, in three stages (refuse
on a bad LAT, WRAP_LG, PAGE_LG, a CS# maximum with ``D < 1``, a timeout of 0
or above ``D``, or a wake pulse not below ``CS_MAX``). A refused commit never
holds the channel (design review DR-25). An accepted one raises ``rg_hold``,
waits for ``ch_idle``, sends template ``8 + cs`` through the maintenance slot
when SEND was set, copies shadow to active and drops ``rg_hold``. Doing the whole commit as one step keeps acknowledged posted
writes and the device's own configuration in step with the controller's
(design review DR-15). The template table is a flop array read by each channel
with a one-cycle latency.

``els_regs_apb`` captures the address in the setup phase, and every read
select, hit and error term is decoded from that copy, because the port's input
delay leaves too little of the cycle for the decode and the read mux. The read
data is still taken in the first access cycle. Writes decode the live address.

A commit starts only when its CS has no training, verify or switch queued or
running and no sleep cycle is under way. A sleep request that arrives while
the commit drains makes it drop ``rg_hold`` and start over after the wake,
because the entry waits for the traffic held behind the hold. Once past the
drain the commit finishes, and it applies in a cycle with no training of its
CS, ``pm_ack`` low and no CS entering sleep. The power manager reads
``rg_hold`` and starts no sleep op while a commit holds a channel. Enabling a
CS that may be asleep hands the wake to the power manager before the apply. A
commit that changes the ratio of a CS with tracked codes runs the training
engine's ratio switch while the channel is still held, and ends when the
switch ends.

``TRAIN.START[c]`` is set by a start of an enabled CS. The register block
cannot see whether the engine still holds that request or has taken it, so it
clears the bit only after a training end of the CS (a passed verify is not
one) once ``tr_busy[c]`` is low. A start while the CS trains leaves a request
queued in the engine, which keeps ``tr_busy[c]`` high across the end of the
running training. A start made during a sleep cycle waits in the engine outside
``tr_busy`` until the wake has ended, so the block holds the bit while
``pm_close`` is high and for one cycle after. The bit therefore stays 1 past
the end of its own training while a verify, switch, measurement or automatic
retraining of the same CS is queued, until that has ended as well.

The tracker region of ``els_regs_trk`` holds four words per CS in its
acquisition block: ``TRK_ACQ``, ``TRK_REF``, ``TRK_EST`` and ``TRK_LIMIT``,
picked by the word address. ``TRK_LIMIT`` is a plain read-write word. Its
unused bits are masked at the write, so they read 0, and each byte lane is
written on its own strobe. Its ACQ_STARVE and SLEEP_CAP fields leave
``els_regs`` as ``rg_trk_acq_starve`` and ``rg_trk_sleep_cap``, one slice per
CS. The top level hands each channel the slices of its two CS, and
``els_chan`` and ``els_trk`` pass them to the ``cfg_trk_acq_starve`` and
``cfg_trk_sleep_cap`` inputs of each ``els_trk_cs``. Nothing else drives
these inputs.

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

Maintenance slot
----------------

Each channel has one maintenance slot, run by ``els_mnt_arb``. The power
manager, the training engine, MNT and the tracker each raise a request, and
the arbiter grants them in that order of priority. It then offers the op to
the scheduler, which takes it between two bursts and never inside one. Only
one maintenance op is in flight at a time, so a compare result or an op end
always belongs to the owner of the slot.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Owner
     - Op
     - Codes and length
   * - power manager
     - register write (sleep template) or wake pulse
     - live codes of the CS, no data
   * - training
     - pattern read, template 4, destination CMP
     - the read's own codes, 16 bytes, or 8 bytes for a verify or window
       read
   * - MNT
     - register write or wake, as written
     - live codes of the CS, no data
   * - tracker
     - pattern read, template 4, destination CMP
     - the probe's codes, 8 bytes, under the probe's own CS# limit

The arbiter moves from idle to offer to run. A requester whose CS is blocked
by the power manager keeps its request up and is taken after the wake, while
the power manager's own ops are never blocked. A probe is eligible only when
the training engine does not hold the channel (``tr_lock``), no sleep entry or
exit is under way (``pm_close``) and the allowance covers the probe's bound.
The arbiter drops a probe in the cycle ``pm_close`` rises. The tracker sees
``pm_close`` as a block of both CS and withdraws the probe one cycle later.
The slot fields are registered when the op is offered. An offer is hidden from
the scheduler as soon as its owner drops the request, and withdrawn in the
cycle after its CS is blocked, so an op can still be taken in the first cycle
of a block (design review DR-59). That op runs before the power manager's own
op, which needs the slot too. A pattern read cut at the CS# limit or timed out
compared only part of its bytes, so the arbiter reports every DQ as failed, no
byte as matched, and raises ``tr_res_bad`` or ``dt_res_bad``. The next op of
the channel cannot change the codes at the PHY before the last word of a
pattern read is back, because the sequencer takes a new op only once its count
of words in flight is zero and the read path has drained.

A probe offer is shown to the scheduler only while the sequencer is idle, so a
taken probe never waits behind a burst. Until then ``ma_hold`` holds new
traffic, except while the running burst can still take a chained piece. The
scheduler sees ``sq_burst_open`` one cycle late, so the arbiter lets traffic
through only when the burst was open in this cycle and the one before. The
boundary then goes to the probe, and a probe that waits for the allowance
holds nothing. While a probe runs, ``ma_cs_max`` carries the probe's CS# limit
to the sequencer for both CS.

Probe allowance
~~~~~~~~~~~~~~~

``els_mnt_allow`` keeps the channel's allowance as the specification
describes it (Probe allowance, under Drift tracker). It has four parts.

* Bounds. A three-stage pipeline per CS forms the probe's CS# limit from LAT
  and the CK ratio, holds it to ``CS_MAX`` and adds the tail after CS# rises.
  The cap, the larger bound of the enabled CS, is registered once more. The
  CS# limit of the third stage travels with the bound into the grant test,
  so a probe is always cut at the limit its bound was formed from.
* Channel time. A small state machine goes from idle to granted when the
  scheduler takes the probe, to charging when CS# falls, and back to idle at
  the end of the channel time. It follows the PHY pins only: a count of
  periods whose word has not returned (``ck_en`` up, ``rx_valid`` down), the
  cycles since the last word, and the cycles with both CS# high. It needs
  nothing from the sequencer or the read path.
* Level. A signed register of ``ALLOW_LEVEL_W + ALLOW_FRAC + 1`` bits, so an
  overdraft would show as a negative level, which the checker asserts never
  happens. Every cycle adds one step: the share, or the share less one whole
  cycle while charging, formed by setting the top bits of the step rather
  than with a subtractor. The charge of a window cycle is taken one cycle
  later and stops at the bound paid for at the grant. The cap test uses the
  level of the cycle before, which keeps the compare off the adder, and that
  is why the level can pass the cap by two shares. Nothing clips the level,
  so an allowance gathered under a larger cap is kept when the cap falls.
* Grant test. The whole part of the level is compared with the bound of
  each CS and registered, together with the bound and CS# limit it was made
  against, so the compare stays off the arbiter's offer. Outside a probe the
  level only grows, so a test one cycle old still holds, and the grant pays
  that same bound. The test passes only while no probe is granted or
  charging, so one probe is paid for at a time.

Training
--------

``els_train`` runs one job at a time per channel: a full training, a ratio
switch, a wake verify or the window measurement queued by a firmware write of
the live codes. Wake verifies go first, then a ratio switch, then queued
trainings in CS order, and queued measurements last. A training or
measurement of an enabled CS waits while the CS is asleep or a sleep cycle
holds the channel. A training for a disabled CS is taken at once and ends
with NOT_READY. While a job runs, ``tr_hold`` stops new traffic of the
channel, ``tr_lock`` keeps probes out, and a ratio switch blocks its CS. The
training reads reach the PHY through the maintenance slot.

A full training passes through three units. The sweeps of steps 1 to 4 are in
``els_train_sweep``, the window measurement of step 5 in ``els_train_window``
and the results of step 6 in ``els_train_load``. The sweeps and the short
verify sit together in ``els_train_meas`` and hand their reads to
``els_train_read``, which offers one read at a time to the maintenance slot
and returns its result to the engine that owns the running job. The window
unit issues its own reads. While the job is in its window state, ``els_train``
connects the read port to it, with the deskew codes of step 4 (or the live
ones when it measures at the live codes), the 8-byte length and compare
shift 0.

1. Taps per CK runs in ``els_train_ck``, which owns the read code, the shift
   and one deskew code for all eight DQs until it hands taps per beat back to
   the sweep. It takes the pass of DQ0 alone. The intended beat and the
   neighbouring beats are swept with steps of their own, and the offsets of
   16 and 15 taps that deskew 0 and 31 add are folded into the two
   subtractions that give taps per beat.
2. Round trip. ``els_train_read`` times every read of the sweeps from its
   first CA period to its first returned word, and the last value of step 1
   is written to ``CH.RX_DELAY``.
3. Strobe. The early and late searches are two instances of
   ``els_train_edge``, run one after the other on the same read code. The
   common window is reduced one DQ per cycle, so each stage holds one
   compare. Step 3 starts in the cycle step 1 ends, and ``els_train_load``
   latches the last sensor code seen then as ALIGN.
4. Deskew. Both sides of the confirming sweep are instances of
   ``els_train_side`` driven by one pair of states. The sweep hands the
   window unit ``S - floor(w/2)`` and ``S + floor(w/2)`` (``sw_early``,
   ``sw_late``), from which it places its zones. They are formed in the
   state that writes the corrected deskew codes, which also ends the sweep.

The choices below are ours and go beyond the specification:

* In step 1 the random zone at the late edge of the previous beat can pass
  DQ0 at shift 0 far below the intended window. The next beat then fails just
  above it, so a failing first read at shift +1 sends the sweep back to
  shift 0 above the false window.
* DQ0 can miss for two taps at the early edge of the next beat's window. That
  window therefore ends only at two failing reads in a row, and the first of
  them is kept as its edge.
* The confirming sweep moves the strobe rather than all eight deskew codes,
  so the codes of strongly skewed DQs are never clamped at 0 or 31.

Window measurement
~~~~~~~~~~~~~~~~~~

``els_train_window`` keeps no per-read results. It reads the early zone and
then the late zone, two reads per code, and adds each result as it arrives:

* every DQ's count into its zone sum ``T_i`` (8 bits per DQ);
* every count into the sums of the nine ladders at ``Q0`` to ``Q0 + 8`` of
  the zone (8 bits each), because the read at zone code ``k`` is rung ``i``
  of the ladder at ``Q0 + k + 4 - i``. Only these nine can hold the two
  ladder positions of a reference;
* per DQ, whether both reads at the first and at the last code of the zone
  matched every byte or none, for the range check.

After the last read of a side, one DQ per cycle reduces the sums to the
smallest ``T_i``. That DQ gives the common edge on either side, since the
latest early edge and the earliest late edge both belong to the DQ with the
fewest matches. The rest of the side is one add per state: the zone base, the
edge, the ladder position ``Q_a`` held to the zone, the two ladder sums with
the rungs outside the zone filled in (16 per rung inside the eye, 0 outside),
their sum, the mean reading and the reference, held to ``KREF_W`` bits. A side
therefore ends 17 cycles after its last result.

Two more states follow the late side. The centre is the sum of the halves of
E and L, exact because both edges are multiples of 1/16 tap, and 16 bits hold
it over the whole tap range. The strobe is the upper byte of ``C + 1/2``, and
the fraction is its lower byte with the top bit inverted and copied into the
sign, so neither needs a subtractor. The whole-code edges are rounded and
clamped in the same state.

Both zones are checked against the tap range before the first read (TRUNC_LOW,
then TRUNC_HIGH). An edge outside its zone is noted when its side has been
reduced and ends the measurement with DESKEW_RANGE only after the late side,
so both zones are always read. NO_WINDOW is found at the centre, and a timeout
in any read ends the measurement at once.

Results
~~~~~~~

``els_train_load`` loads the tracker and writes the stored set of the ratio
latched at the start in the same cycle, both from the window's results, and
the engine then updates ``TR_STATUS``. A measurement at the live codes only
loads the tracker (see Verify or measurement). The set's DRIFT is formed one state
earlier. A training that replaces VALID codes of its own ratio sends its
strobe change to the tracker as ``tr_ld_drift_add``, and the set takes the
live R plus that change, held to its range, so a later load of the set does
not count the change twice.

The load and apply requests leave ``els_train_load`` from flops, and the
tracker registers them once more before it decodes them. A wait for an apply
ends when the pending offset of the CS reads zero with no reference request
out and at least 5 cycles have passed, or after 63 cycles whatever the
tracker shows. A wait for the reference of a loaded set ends the same way
once the answer has arrived or the predictor is disabled.

Short verify
~~~~~~~~~~~~

``els_train_verify`` runs the rounds with the tracker's ladder
(``els_trk_ladder``) and reading (``els_trk_reading``), so a verify probe
reads exactly like a tracker probe. A probe takes the tracker's probe code of
its side when it is issued. At its result the verify takes the tracker's edge
estimate of that side and its reference. The engine starts a verify only on
codes with both references taken, so every error is taken against a
measured reference.

The arithmetic runs one add per state: the reading, the reading less the
reference, and the error, with the width ``L - E`` taken beside the late
error. The round then forms ``e_E + e_L`` with its rounding term and the
spread ``e_L - e_E``, and last d, the settle test and the eye. Keeping the sum
rather than d until the last state keeps the half tap of d. A round whose d is
not 0 raises ``vf_shift`` with d on ``vf_move`` and then waits 22 cycles, so
the next probe takes its code 24 cycles after the request. The centre read
uses the live codes.

Verify or measurement
~~~~~~~~~~~~~~~~~~~~~

Every wake verify (at a handshake exit or for an enabling commit), every
verify of a switch after its set load and every measurement queued by a
firmware write passes through one decision state
(``JB_VERIFY_START``), which looks at the live VALID and at the tracker's
taken flags of the CS:

* codes that are not VALID end the job with nothing to verify and no
  report, whether it is a wake, a switch or a queued measurement;
* a queued measurement whose CS has both references again, because a
  training or a set load came first, ends without a report;
* codes with both references run the short verify;
* codes without both references run ``els_train_window`` at the live codes,
  unless the tracker's width W of the CS is 0, which leaves no zones to place.
  Those codes are kept untracked and the job ends without a report.

The measurement starts the window unit with the tracker's
``TRK_CODES.EARLY`` and ``LATE`` of the CS in place of ``sw_early`` and
``sw_late``, so its zones are placed by the same rule as in training. The
read port takes the live deskew codes from a register that follows them until
the job enters its window state and then holds, so a firmware write during
the reads does not reach them. ``els_train_load`` takes the sensor code seen
as the window starts as ALIGN, because the offset predicted up to then is
already in S. A passed measurement goes through the store states like a
training. The tracker is loaded with the window's strobe, fraction, width and
references and with the live deskew codes, and its strobe change counts into
R through ``tr_ld_drift_add``. No stored set is written, ``TR_CK`` and
``TR_EYE`` keep their values, and the job reports VERIFIED.

A measurement that fails after a wake, a switch or an enabling commit sets the
retraining flag and runs the full training, as a failed verify does, so a
retraining that also fails clears the live VALID and that of a loaded set. A
failed measurement queued by a firmware write ends the job and reports a
failed training with the window's reason. It never retrains, because
firmware chose those codes. A register notes a firmware write to the job's
CS while the job runs. A measurement that ends with it set loads and reports
nothing, because its codes were rewritten, and the write's own measurement,
if it queued one, follows.

A firmware write queues a measurement by setting a pending bit of its CS when
it writes VALID = 1 to an enabled CS whose tracker width W is not 0. The
zones are placed from the edge estimates, which need W, and W is 0 after
reset until a training or a set load. The job takes the bit, waits 8 cycles
until the tracker shows the write in its edge estimates, and then enters the
decision state. While a sleep cycle closes the ports (``pm_close``), pending
bits are neither taken nor counted in ``tr_busy``, so they do not hold up the
drain, and they are taken after the wake.

The tracker drops a firmware write that falls in the cycle of a load of the
same CS (a training result, a set load or a verify move). The engine masks
such a write with ``tr_ld_valid`` before it reaches the pending bit or the
register of the running job, so the job goes on with the loaded codes.

Stored sets and ratio switching
-------------------------------

``els_tset`` holds the eight sets as flops in the register block, one record
of ``TSET_W`` bits per set. APB sees each set as eight 32-bit words, of which
the last two are reserved. A write is merged into the words of its set with
the writable bits masked per word and then turned back into the record. Each
channel reads one of its four sets through a register, one cycle after it
gives the index, and writes a whole record in one cycle. A switch holds the
index from its start, so the read in step 3 finds the set already there. When
APB and a channel write the same set in the same cycle, the channel's write
wins, because it follows a measurement.

A ratio switch is a job of ``els_train`` that runs while the commit holds the
channel:

1. Apply the whole estimate and wait for the tracker.
2. Write the live codes and the tracker's view of the eye back into the set of
   the old ratio when the live codes are VALID. The references are held to
   ``KREF_W`` bits on the way, REF_OK is set when both are taken, and the
   fraction and width are ``dt_frac`` and ``dt_width`` as the tracker reports
   them.
3. Read the set of the new ratio. The difference ``R - DRIFT`` is formed in
   the cycle the set is read and added to its strobe in the next. If the set
   is VALID, the strobe is clamped to 0 to 255 and loaded with the set's
   deskew codes, ALIGN, fraction, width, references and REF_OK as stored.
4. Wait until the tracker has the reference prediction of ALIGN, apply the
   whole estimate, and run the short verify, or the window measurement when
   the set has REF_OK = 0. The channel stays held until the switch ends.
5. Run a full training when the set is not VALID or the verify or
   measurement fails. When that training fails too, clear the live VALID of
   the CS and the VALID of a set that was loaded.

The drift term R is a signed ``DRIFT_W``-bit count of taps per CS, kept by
the tracker. A load adds its drift term into R, saturating at the range.

Drift tracker
-------------

``els_trk`` serves both CS of a channel. It picks the probes, forms the
probe deskew codes with ``els_trk_ladder`` and the reading of each result
with ``els_trk_reading``, and registers the reading before the CS sees it.
Each CS has an ``els_trk_cs`` that holds the live strobe S and deskew codes,
VALID, TRACKED, R, the loop offset F, the reference prediction REF, the apply
of the whole estimate, the sleep cap, the probe timer and the counters. Its
``els_trk_loop`` holds V, W, the edge references, the latest error of each
side and the acquisition, rebuilds the estimates C, E and L, and works each
reading into the state.

The per-CS module makes at most one change of S or F per cycle (V is added to
F in the same cycle), in this order of priority:

1. a load from training or a set, a verify move or a firmware write of the
   live codes;
2. the move of an apply;
3. the F step of a reading;
4. one tap at an update.

Loads and firmware writes are registered in ``els_trk`` before they are
decoded, so their decode does not share a cycle with the wide code updates
behind them. Every signed sum that is narrowed to a field (R, the error, A,
``dt_offset`` and ``dt_frac``) goes through the function of ``els_sat.vh``.

Eye estimate and loop
~~~~~~~~~~~~~~~~~~~~~

F has ``TRK_LOOP_W`` bits. In every cycle it takes F + V, with V replaced by
0 while the sleep cap holds it back, and at most one other term: the verify
move, the taps an apply takes out, the loop's step, or one tap for a strobe
move. Three candidate sums are formed in parallel, each
over two more bits than F and each held to the range of F on its own, the two
guard bits showing an overflow without a compare:

* F + V + the verify move, the complement of the apply's taps with a carry
  in, or the loop's step, picked before the adder by decodes of registers;
* F + V less one tap;
* F + V plus one tap.

Only the tap-move decision selects late, among the three held sums. Each sum
is a carry-save stage followed by a carry-select adder split in two halves.
The adders are written out as gates, because synthesis shares sum operators
under a select, which would put the tap-move decision in front of a carry
chain.

The tap-move decision compares Pend and ``X = Pend + F`` with plus and minus
one half. Each compare is the sign of P, REF, F cut to 1/256 tap and the
half-tap constant, summed the same way in carry-save form with a carry-select
finish, straight from registers. The compares take P and REF whether or not
Pend is active. ``pd_en`` arrives late from the registers and picks, after the
adders, between these outcomes and those of F alone, whose compares with one
half are read from its top bits.

The estimates are rebuilt every cycle in a pipeline of registers:

1. S and Pend are registered in ``els_trk_cs``, and F cut to 1/256 tap in
   ``els_trk_loop``, so all three arrive one cycle late together;
2. ``C = S + Pend + F``, two bits wider than an edge;
3. E and L, and the same plus half a tap, with the half width and the
   references already added to the half-tap constant in registers of their
   own, so a code read is only a clamp;
4. the probe codes of both sides.

A load therefore shows in ``TRK_CODES`` and in the edge outputs to the short
verify 5 cycles after it reaches the tracker's ports, and in the probe codes
one cycle later. A tap moved between S, Pend and F never shows in C.

A reading runs through register steps: the difference to the edge estimate,
the error, the three shifts with the run value, the F step with the threshold
compares and the sums for V and W, the limits of V and W, and the eye check
with the start of an acquisition. The F step waits while an apply is under
way. A reading therefore changes F
6 cycles and V and W 7 cycles after its result, of which one cycle is spent in
``els_trk``. Every gain is a shift. The rate step shifts e by RATE_SHIFT less
12, which equals ``(e << 12) >> RATE_SHIFT`` without the wide operand. A load
or a firmware write drops a reading that has not made its F step. After the F
step only a set load or a firmware write drops it, because they replace what
the rest would change, so a reading finishes across a verify move. The
one-tap update of a reading comes when its steps are done, so the move it
allows sees the new F. A burst boundary or the result of another CS counts at
once.

Every reading is taken against a reference. References come only with a
load: a training result, a set with REF_OK = 1 or a window measurement at the
live codes. A load without them and a firmware write set both references to
0 and clear their taken flags, and the CS then gets no due probes until a
load brings them (see Probes below). The training engine measures codes
loaded without references before the CS takes traffic, and codes written by
firmware when it can place its zones (see Verify or measurement).

The apply of the whole estimate runs in ``els_trk_cs`` once no reference
request of the CS is out. It captures ``floor(Pend + 1/2)`` and
``floor(X + 1/2)``, then forms ``S + p`` clamped and m, then ``S + m`` clamped
with the part of m that S takes, and makes the move 4 cycles after the
capture: S, F less the taps that left it, R, and REF plus p taps. F and S
wait for it, and a load in between cancels it and asks for it again.
``dt_applied`` rises 4 cycles after the move, when the pending offset and the
estimates show it.

Acquisition
~~~~~~~~~~~

The acquisition is part of ``els_trk_loop``. The run counts run values m
rather than errors. Two registers hold the latest error of each side, each
with a flag. A reading writes the error of its side at its F step, whether
the CS acquires or not and whether it is saturated or not. A training
result, a set load, a measurement's load and a firmware write clear both
flags, while a verify move, a wake's apply and the start of an acquisition
leave them. In the shift step the reading forms m from its own error and
the other side's latest one as the sum of both shifted right by one, plus
one when both are odd, which gives ``floor((e + e_other) / 2)`` without an
adder wider than the error. While the other side's flag is clear, m is the
reading's own error.

The compares of m with plus and minus THRESH are made from its register, and
the run advances with the reading's F step, so an acquisition it starts
begins at the eye check, after the reading's own update. A run that reaches
RUN or more starts one, so lowering RUN below a run already counted does not
lose it. Each reading takes the acquisition flag when it enters the steps and
is worked in by those rules to the end.

The run keeps the sign of its last reading. The start is made at the eye
check, after the reading's own rate step, so the sign is compared with V as
that step left it. An acquisition started by the run against the sign of a V
that is not 0 clears V in the cycle it starts, with the same priority as a
firmware write. The window's sum then gives the whole new rate. An
acquisition started by a load, or by a run with the sign of V, keeps V.

The rate window is a 32-bit down-counter loaded with ``2^LEN - 1``, which
counts the cycles in which the CS is VALID and TRACKED, including those in
which the sleep cap keeps V out of F. It opens once per acquisition: a flag
set at its end keeps a reading worked in after the end, while V still waits
for A, from opening it again. A is a 32-bit sum held to its range. The
window's end takes two stages, the arithmetic shift by LEN and then the add
to V with its limits, and the acquisition ends with the add.

The strobe's lead is a two-bit register of ``els_trk_loop`` (on and up). A
reading's add sets it once ``|A|`` reaches a tap while the window is open,
and it keeps its sign until the window closes or an acquisition starts.
``els_trk_cs`` adds plus or minus 3/16 tap to the constants of its move
compares, so each compare still has one carry-save input. The centre, the
errors, A and the probe codes never see the lead.

Sleep cap
~~~~~~~~~

The sleep cap is part of ``els_trk_cs``. Its block is the tracker's block
input of the CS, which the channel forms from the power manager's block of
the CS and ``pm_close``. It is registered once, and while the registered
block is high a sum of ``TRK_SLEEP_CAP_W + TRK_LOOP_FRAC + 1`` bits adds
``|V|`` in every cycle in which V runs into F. ``|V|`` is V with its bits inverted when it is negative,
with the sign as carry in, so it needs no adder of its own. The whole taps of
the new sum are compared with SLEEP_CAP and the result is registered as a
full flag, which takes V out of the sums of F from the next cycle. The add
that reaches the cap is therefore the last one, and the sum passes the cap by
less than one cycle's V. The flag falls with the block and the sum clears
once the registered block falls, so each block starts from 0. The few cycles
from the end of the wake time to the wake's apply are not capped.

Both the block and the compare are registered because the power manager's
outputs and the register block would otherwise reach the sums of F, which
already hold three carry-select adders in their cycle. The tracker sees a
block one cycle late for that reason.

Probes
~~~~~~

Due points lie on a free-running grid of ``PERIOD`` cycles that runs on
through sleep, so neither a late probe nor a blocked one shifts the next. A
point that falls while a probe is still due is absorbed by it. A set load and
an acquisition started by a persistent error restart the grid at the
acquisition period, held to at least one cycle, and the grid returns to
``PERIOD`` when the acquisition ends. A count left from a longer period
restarts at the new one. The grid runs for a CS that lacks a reference, but
no point is raised as due for it, and a due probe is dropped when its
references are cleared. A due probe is taken in an idle slot, or at once
when it has starved, and the arbiter then places it at the next burst
boundary once the allowance covers it. The two CS take turns when both are
due.

The wait of a due probe is counted from its due point. The starvation time
is picked in front of the compare with that count, ACQ_STARVE while the loop
reports an acquisition and STARVE otherwise, and the compare is registered.
A CS whose acquisition starts or ends while its probe waits therefore
changes its limit at once, and the probe starves one cycle after its wait
reaches the limit in force.

A probe whose CS is blocked, or stops tracking, before the arbiter takes it
is withdrawn, and the CS waits for its next due point. The channel passes
``pm_close`` to the tracker as a block of both CS. A load or firmware write
while the probe waits or runs, including one in the cycle it is taken, makes
its result stale, and a stale result counts only as an update for the strobe
moves, like the result of the other CS. The sequencer changes codes only with
both CS# high and every returned word in, so a probe's word is never captured
with the next code (DR-17). Events are registered before the 32-bit counter
increments, which keeps the increments off the paths from the channel's
handshakes.

Predicted offsets
~~~~~~~~~~~~~~~~~

The tracker keeps the latest sensor prediction of the predictor. REF has two
guard bits over a prediction, so whole-tap moves never wrap it. Pend is
formed at full precision, and it is zero while the predictor is disabled, no
prediction has arrived, the reference is being requested or the codes are
not VALID. A load asks for the reference of its alignment code. A firmware
write takes the latest prediction as reference, or asks for the reference of
the last sensor code when there is none yet. Each channel has one request out
at a time, and its two CS take turns. An answer is matched by channel and CS,
and it is dropped when a reload or a firmware write has made it stale. The
alignment code advances once a prediction rounds to no whole tap.
``dt_offset`` and ``dt_frac`` are X registered once and narrowed to their
widths.

Drift predictor
---------------

``els_pred`` follows *Numerical Function Generators Using Edge-Valued Binary
Decision Diagrams*, sections III and IV. The tables are computed offline
(``dv/pred/pred_table.py`` for the testbench) and loaded through APB. The
segment index encoder ``els_pred_sie`` is the two-cell LUT cascade with an
arail adder (the EV form of section IV-A), and ``els_pred_eval`` holds the
segment table and evaluates the second-order polynomial in Horner form.

The segment table is four arrays (LG, C2, C1, C0) of 64 entries rather than
one wide word, so each coefficient register can be written alone. C1 and C0
are read in the stage before they are used. LG is held in flops and read with
the index register, so ``d`` is masked in stage s3 and the C2 read of s4
feeds only the multiply. Coefficients are 18-bit signed
with scales C2 * 2^-30, C1 * 2^-19 and C0 * 2^-8. Both products drop 11
fraction bits with rounding, which is done by adding the highest dropped bit
as the carry-in of the following adder. The sum is one bit wider than
either addend and cannot wrap, so the saturation is taken from its bits above
the result width. The segment offset ``d`` is ``X`` with
the bits at and above LG cleared, since a segment starts on a multiple of its
width. An LG above 10 keeps every bit.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - take
     - arbitration in the cycle of ``temp_valid`` or a tracker request
   * - s0
     - cell 1 read at ``X[9:3]``
   * - s1
     - cell 2 read at ``{RAIL, X[2:0]}``
   * - s2
     - index = ARAIL1 + ARAIL2, modulo 64
   * - s3
     - LG selected and ``d`` masked, C2 read at the index
   * - s4
     - ``t = C2 * d``, C1 read
   * - s5
     - ``u = sat18(C1 + rnd(t, 11))``
   * - s6
     - ``v = u * d``, C0 read
   * - s7
     - ``y = sat16(C0 + rnd(v, 11))``
   * - s8
     - broadcast on ``pd_valid``

A prediction therefore reaches the trackers 9 cycles after its
``temp_valid``. A sensor code is taken in its own cycle, so every reading is
evaluated with the same latency and none is lost to a collision. The
channels' reference requests use the cycles without a reading and take turns.
Sensor predictions also update ``PRED_OUT``. Every stage is dropped while the
predictor is disabled, so no answer from before a disable reaches the
trackers after the next enable, and ``pd_reload`` pulses once on each enable.
The tables are accessed through APB only while the predictor is disabled.

The pipeline runs on its own gated clock. Each stage needs a gated edge at the
end of the next cycle, so the enable flop is set just in time and the hold
counts from the last edge used.

Power manager
-------------

``els_pwr`` synchronizes ``pwr_req`` through ``els_sync2`` and steps through
five phases.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Action
   * - RUN
     - normal operation
   * - DRAIN
     - ``pm_close`` high: AW and XIP AR closed, AR closed once every accepted
       write has its data (DR-16), prefetch and probes stopped. Waits for
       both ports and channels idle and no training, verify or switch
       queued or running
   * - ENTER
     - ``pm_hold`` high on both channels, ``pwr_ack`` not yet high. Each
       enabled and awake CS gets its sleep template from ``PWR_CTRL.MODE``
   * - SLEEP
     - ``pwr_ack`` high, waiting for ``pwr_req`` to fall
   * - EXIT
     - wake pulses, wake times, applies of the whole estimate and short
       verifies (or window measurements of codes without references), with
       ``pwr_ack`` still high. Then back to RUN, which drops
       ``pwr_ack``, or to DRAIN when ``pwr_req`` has risen again

Idle is trusted only when it has been seen in two cycles in a row with the
ports already closed, because a transfer accepted in the last open cycle
reaches the idle inputs one cycle late.

Each CS has an ``els_pwr_cs`` with the states AWAKE, UNKNOWN, ENTER, SLEEP,
WAKE_OP, WAKE_TIME, APPLY, APPLY_WAIT, VF_WAIT and VF_RUN. A CS leaves reset in UNKNOWN
(``PWR_STATUS`` state 2). It is not blocked there, and a handshake sleep
leaves it alone. ``pm_block`` of a CS is high from its entry op until its wake
time has ended, and the CS records why it woke:

* handshake exit: apply the whole estimate and verify an enabled CS;
* a commit enabling a CS in UNKNOWN: pulse and wake time with the committed
  values, then AWAKE, and the commit applies;
* a commit enabling a CS with valid live codes: after the wake, if one is
  needed, the whole estimate is applied and a short verify, or a window
  measurement of codes without references, runs before the commit is
  answered;
* an MNT wake: the wake time starts when the op has ended, and a new MNT
  pulse restarts it.

A verify waits in APPLY_WAIT until the tracker reports the apply done
(``dt_applied``, taken without a flop) or for at most 64 cycles, so a tracker
that never reports cannot hold the wake.

Each channel has one op port. Its two CS take turns, lower CS first, and the
second CS's op is issued in the cycle the first one's ends, so the wake pulses
go out back to back with the channel's CS# high time between them. The
training engine verifies one CS per channel at a time, and the second CS is
granted in the cycle the first one's verify ends.

Clock gates
~~~~~~~~~~~

Three kinds of gate (``els_clk_gate``) are built, each with its own hold
counter loaded from ``PWR_CTRL.HOLD`` while the datapath is in use:

* the channel datapath in ``els_chan`` (read path, write path and the RAM
  side of both buffers). It is in use while the queue holds an entry, an op
  runs, returned words are outstanding, a buffer holds data or is pushed or
  popped, or a completion pulse is out. The enable is a flop, so a use keeps
  it high in the next cycle as well, which is also the first hold cycle. A
  use that starts from idle is announced one cycle ahead: the scheduler
  takes a queue entry or a maintenance op (it is busy from the next cycle),
  or the system port loads a packed word for the channel (``sp_wb_load``),
  which it pushes one cycle later at the earliest. A maintenance op that
  waits for the scheduler does not count;
* the XIP line store in ``els_xip_buf``, in use while a line fills;
* the predictor pipeline in ``els_pred``, as above.

Queues, handshakes, timers and registers stay on the free clock.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Plan
   * - 333 MHz at the ASAP7 slow corner
     - one 32-bit add or one 18x18 multiply per stage, hazards computed at
       enqueue, APB reads decoded from the held address and their data
       registered
   * - Full training, 40,000 cycles
     - the reads counted under Read budget in the specification, each of
       about 100 cycles
   * - Re-lock after deep power-down, 4,000 cycles
     - at most 9 pattern reads per device for codes with references, and
       the sleep cap keeps what the rate carries through a long sleep
       within the verify's reach
   * - Prediction within 16 cycles of ``temp_valid``
     - a 9-cycle pipeline, sensor codes never wait
   * - Strobe within 2 taps, probes at most 2%
     - one probe per ``PERIOD`` at about 50 cycles of channel time, and the
       probe allowance as the hard limit on the share
   * - Sequential 128-byte reads at least 80% of raw bandwidth
     - chaining up to the page boundary. ``make test-traffic_bw`` measures
       the target
   * - Sparse reads, clock enables low 95%
     - about 100 active cycles per read plus about 50 per probe.
       ``make test-pwr_sparse`` measures the target
