PSRAM device and PHY model
==========================

The testbench puts one PHY model on each channel's PHY interface, and each PHY
model holds two device models, one per CS#. The device uses the project's own
command-address layout, since the controller carries no vendor encoding. The
PHY works in CK periods and delay-line taps. It sees no timing below a clock
cycle, and such timing shows up only as the position of the read eye against
the strobe and deskew codes.

The model lives in ``dv/model/psram_phy.py``. The top-level harness
(``dv/env/els_env.py``) creates both PHY models, starts them with the clock
and tells them the CS# limit and CS# high minimum of every commit.

Sampling and returned words
---------------------------

The model samples the controller's PHY outputs once per ``clk`` cycle, half a
cycle after the rising edge, and drives its inputs at the same point. A
signal is said to be high "in cycle n" when the rising edge that starts
cycle n launched it.

* A cycle with ``ck_en`` high starts one CK period of ``K`` cycles, ``K`` = 2
  for ``ck_div`` = 0 and 4 for ``ck_div`` = 1. The period goes to the device
  whose CS# is low and carries ``dq_out[7:0]`` on the rising beat and
  ``dq_out[15:8]`` on the falling beat.
* Every period is answered by exactly one returned word. A period started in
  cycle ``n`` is returned with ``rx_valid`` high in cycle ``n + RX``, where
  ``RX`` is the receive delay. ``RX`` is drawn once per run and channel,
  uniformly from 4 to 10 cycles, unless the test fixes it. It is always
  shorter than the CA phase plus three periods at clk/2 (12 cycles).
* ``rwds_in`` holds the RWDS level at the two beats of the period, bit 0 at
  the rising beat. ``dq_in`` holds the two bytes as sampled through the eye
  with the ``strobe_code`` and ``deskew_code`` present in the cycle the word
  is returned, not in the cycle the period was sent.
* In periods where the controller drives DQ (CA, register data, write data),
  ``dq_in`` returns ``dq_out`` unchanged, and ``rwds_in`` returns the
  device's CA level or the controller's write masks.
* Words in flight are dropped while ``rst_n`` is low, because the PHY is
  reset with the controller. A test can turn this off
  (``flush_on_reset``), and the words then come back on time, also after
  reset has ended. The controller must drop them.

Command-address layout
----------------------

The CA phase is six beats in three periods.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Beat
     - Period, beat
     - Contents
   * - 0
     - 0, rising
     - command byte
   * - 1 to 4
     - 0 falling to 2 rising
     - 32-bit word address, MSB first (beat 1 holds bits [31:24])
   * - 5
     - 2, falling
     - zero

Word address ``a`` names the device bytes ``2a`` (rising beat) and ``2a+1``
(falling beat). For a register write the address field holds the register
number. Command byte bits:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Meaning
   * - 7
     - 1 read, 0 write
   * - 6
     - register space
   * - 5
     - 1 linear burst, 0 wrap burst in the configured wrap size
   * - 4
     - pattern read

The device accepts exactly these commands. Any other command byte is a
violation.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Command
     - Byte
     - Data phase
   * - Read
     - 0xA0
     - memory bytes from ``2a`` upward
   * - Write
     - 0x20
     - memory bytes from ``2a`` upward, RWDS masks
   * - Wrap read
     - 0x80
     - memory bytes in wrap order inside the wrap container of ``2a``
   * - Wrap write
     - 0x00
     - the same, written
   * - Pattern read
     - 0xB0
     - the 16-byte training pattern, repeated, from its first byte
   * - Register write
     - 0x60
     - one period with the 16-bit value, high byte on the rising beat

Device registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Register
     - Bits
     - Meaning
   * - 0 CFG
     - [4:0]
     - initial latency count, 3 to 16 (a write outside this range is a
       violation)
   * - 0 CFG
     - [5]
     - 1 fixed latency (always twice the count), 0 variable
   * - 0 CFG
     - [7:6]
     - wrap size: 0 16 bytes, 1 32, 2 64, 3 128
   * - 1 PWR
     - [15:0]
     - 1 enters deep power-down, 2 enters hybrid sleep, at the next CS#
       rise. 0 does nothing. Other values are a violation

CFG powers up as 0x66 (latency 6, fixed, 32-byte wrap), which matches the
controller's reset configuration. Only bits [7:0] of a CFG write are kept.

Bursts
------

The device starts a burst when its CS# falls and ends it when CS# rises.

Latency
~~~~~~~

When the burst starts, the device decides whether it meets a refresh
collision. In fixed-latency mode it always reports one. In variable-latency
mode it reports one with probability ``refresh_prob`` (0.25 by default), or
as told by the ``force_collision`` list, which is used first. With a
collision both RWDS beats of all three CA periods are high and the latency is
twice the count, otherwise RWDS is low and the latency is the count. Data
starts at period ``3 + latency``. Register writes have no latency: their data
period is period 3, and a burst with more than one register data period is a
violation.

During latency periods the device drives RWDS low and DQ with random bytes.

Reads
~~~~~

Each read data beat toggles RWDS and carries the next byte, so the first data
beat raises RWDS. Linear reads run upward from ``2a`` and wrap at the device
size (8 MB by default). Wrap reads walk the container of the configured wrap
size that holds ``2a``, starting at ``2a``, and keep wrapping inside it.

With ``pause_prob`` above zero, every data beat after the first starts a
pause with that probability. A pause lasts a random 1 to 6 beats by default
(``pause_len``), during which RWDS holds its level and DQ carries random
bytes. In the ``no_rwds`` fault mode RWDS stays low for the whole data phase
and DQ carries random bytes.

``pause_plan`` places pauses instead of drawing them. It is a list of
``(n, length)`` in beat order, and every read burst (not a pattern read)
pauses for ``length`` beats once it has delivered ``n`` data beats, so each
piece and each resume meets the same pauses. The beats count from the
burst's first byte, so the bytes of a resume's lead and the even byte of an
odd start count too.

Writes
~~~~~~

Every write data period writes the rising-beat byte and then the
falling-beat byte at the next two addresses, in linear or wrap order as for
reads. A byte whose ``rwds_out`` bit is 1 is skipped but still advances the
address. Every byte written is appended to the device's write log as
``(byte address, value)`` in arrival order.

Pattern
~~~~~~~

The pattern read returns these bytes, repeated, whatever the address:

.. code-block:: text

   FF 00 FF 00 FF 00 FF 00 CC 33 F0 0F 3C C3 69 96

Every bit of the first eight bytes changes from beat to beat, so a probe
sample that the eye takes from a neighbouring beat inside the probe never
matches. The earlier neighbour of byte 0 is a latency beat and the later
neighbour of byte 7 lies past the burst, and both carry random bytes, so a
ladder wholly outside the eye still reads a few matching bytes there. Each bit of the second eight bytes differs somewhere from its value one
and two beats away, which keeps the neighbouring-beat windows of training
apart.

Memory contents
~~~~~~~~~~~~~~~

A byte that was never written reads as

.. code-block:: text

   (31*a + 7*(a >> 8) + 3*(a >> 16) + 0x5A + 0x33*cs + 0x47*e) mod 256

where ``a`` is the device byte address, ``cs`` the global CS and ``e`` the
number of deep power-downs the device has been through (``fill_byte`` in the
model).

Power states
------------

A device powers up awake. After a PWR write it enters deep power-down or
hybrid sleep when CS# rises. Hybrid sleep keeps the memory contents and CFG.
Deep power-down loses the contents, which then read as the fill above with
the next ``e``. With ``dpd_unknown`` set, every byte not written since reads
as a random value instead, so no test can check it against older contents.
The model also returns CFG to its power-up value at a deep power-down. The
interface specification has the device keep CFG in both modes, so the two
agree only while CFG holds its power-up value.

A CS# low pulse with no ``ck_en``, at least ``pulse_min`` cycles long, wakes a
sleeping device. The device is usable ``wake_time`` cycles after the cycle
CS# rose. A shorter pulse leaves the device asleep. A CS# pulse without CK on
an awake device is ignored. The model's defaults are a ``pulse_min`` of 64
and a ``wake_time`` of 1000 cycles. The harness programs the controller with
a wake time of 1200 cycles and a wake pulse of 80 cycles. Because a commit is
refused unless ``WAKE_PULSE`` is below ``CS_MAX``, the pulse is cut to
``CS_MAX - 1`` cycles under a shorter CS# limit. A test that wakes a device
must therefore keep ``CS_MAX`` above 65 cycles.

The first period with CK of a burst is checked against the power state once
per burst. A sleeping device, or one whose wake time has not ended, fails the
test with the state or the cycles still to go. With ``collide_after_wake``
set, the first burst with CK after each wake meets a refresh collision, and
``wake_collisions`` counts these. Every state
change is appended to ``power_log`` as ``(cycle, state)``.

Read eye
--------

Every device has its own read eye, since board delays and skews differ per
device. Delays are counted in taps. Each run draws the tap size ``T`` of a
channel's delay lines uniformly from 28 to 52 ps (40 ps nominal, plus or
minus 30%), shared by both devices of the channel. A beat lasts ``B`` taps,
3000 ps / ``T`` at clk/2 and 6000 ps / ``T`` at clk/4.

For DQ bit ``i`` with strobe code ``S`` and deskew code ``d_i``, the sample is
taken ``I + S - d_i`` taps after the RWDS edge of its beat, where ``I`` is the
insertion offset. The bit is valid in a window of ``W = f * B`` taps centred
at ``B/2 + k_i + o`` taps after that edge, with the per-DQ skew ``k_i`` and the
eye offset ``o``. The sample position relative to that centre is therefore

.. code-block:: text

   p_i = I + S - d_i - (B/2 + k_i + o)

and the strobe code of the eye centre at deskew 16 is ``B/2 + k_i + o + 16 - I``.

The bit takes the value of beat ``m = round(p_i / B)`` counted from the
intended beat when ``|p_i - m*B| <= W/2``, so it is correct only with
``m = 0``. Outside every window it is in the transition between beat ``m``
and the neighbouring beat on the side of ``p_i``. There it takes the beat
farther from the intended one, so a sample just outside the eye takes the
neighbouring beat's value. Beats outside the burst carry random bytes.

Every edge has a noisy zone of ``N`` taps just outside the window, where the
result is random between the two beats. The eye has two kinds of zone
(``Eye.edges``):

* Flat. Within ``N`` taps of either window a sample takes either beat with
  probability one half, drawn once per bit for both beats of a returned
  word. The pass rate is a step from 1 to 1/2 at the window edge and from
  1/2 to 0 at ``N`` taps past it. Since strobe and deskew codes are whole
  taps, the expected pass count of a code changes only when an edge crosses
  a whole code, so no number of reads finds an edge to better than a tap.
* Jitter. The sample position gets a Gaussian sampling jitter of
  ``sigma = N / 4.11`` taps, drawn for every bit of every beat, and the
  windows are sharp with their edges in the middle of the zone, at
  ``W/2 + N/2`` from the centre. The pass rate of a sample at ``p`` from the
  window centre is therefore

  .. code-block:: text

     Phi((W/2 + N/2 - p) / sigma) - Phi((-W/2 - N/2 - p) / sigma)

  with ``Phi`` the standard normal CDF. It falls from 98% at the window edge
  to 2% at ``N`` taps past it (4.11 is twice the 98% point of ``Phi``), and
  the fraction of a tap at which an edge lies shows in the pass counts.

Both kinds put the 50% point of an edge at ``N/2`` taps outside the window,
so they give the same centre and the same mean width. ``N`` = 0 gives sharp
windows at ``W/2`` for both. ``Eye.pass_rate(p, ck_div)`` returns the pass
rate at a sample position for either kind.

The drift tests run on jittered edges, or on flat ones when given
``+DRIFT_EDGES=flat``. Every other test keeps the flat zone that its expected
results were written for.

The eye offset is ``o = drift + step + c * (code - code0)``. Drift adds one
tap, in the direction of ``drift_sign``, every ``drift_period`` cycles.
``step_taps`` is a step set by a test. The last term follows the temperature
sensor code, where ``code0`` is the code at start and ``c`` is
``temp_taps_per_code``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Parameter
     - Default eye
     - Strict eye
   * - Tap size ``T``
     - drawn, 28 to 52 ps
     - drawn, 28 to 52 ps
   * - Eye width ``f``
     - 0.80 of a beat
     - 0.55 of a beat
   * - Insertion offset ``I``
     - ``16 + 0.75 * B`` at clk/2
     - drawn, -24 to -4 taps
   * - Per-DQ skew ``k_i``
     - 0
     - drawn, integer, -12 to +12 taps
   * - Noisy zone ``N``
     - 0
     - 2 taps
   * - Zone kind
     - flat
     - flat, jitter in the drift tests (``sigma`` 0.49 tap)
   * - Drift
     - off
     - off unless set
   * - Sensor coefficient ``c``
     - 1/16 tap per code
     - 1/16 tap per code

The default eye serves the tests that do not train, and it is what a device
gets unless the test asks for another. With the reset codes
(strobe 0, every deskew 16) its sample lies a quarter beat late at clk/2 and
an eighth of a beat early at clk/4, both well inside the window, so reads
are correct at both CK ratios for every tap size. The strict eye is for
training and tracking. Before drift, the whole eye of every DQ lies between
strobe codes 5 and 219 at both CK ratios for every draw, with all deskew codes
at 0 or at 16.

Placing eyes
~~~~~~~~~~~~

A test can place an eye instead of drawing it:

* ``Eye.strict(rng, **fields)`` takes any field as given, for example
  ``skew`` at plus and minus 12 taps, a narrower ``eye_frac`` or a fixed
  ``insertion`` for an eye low in the code range.
* ``PsramPhy.set_tap(ps)`` fixes the tap size of both eyes of a channel, for
  the 28, 40 and 52 ps corners. A size outside 28 to 52 ps raises
  ``ValueError``. A default eye keeps its insertion offset at
  ``16 + 0.75 * B`` for the new size.
* ``Eye.truncate(edge, ck_div, cycle, overshoot)`` moves the insertion
  offset so that, at deskew 16, the window of the DQ nearest code 0
  (``"low"``) or code 255 (``"high"``) runs ``overshoot`` taps past that code
  (6 by default). The overshoot must exceed the random zone, so the end code
  itself always passes and a trainer sees a window truncated at the end of
  the range.
* ``dq_eye_frac``, a list of eight fractions of a beat, gives each DQ its
  own window width in place of ``f``. The common window then runs from the
  latest early edge to the earliest late edge, and the strobe check of a
  burst measures against its centre. A test can also change ``skew`` during
  a run to move one DQ's window on its own.
* ``ratio_eye_frac`` maps a CK ratio to a window width that every DQ takes
  at that ratio in place of ``f`` and ``dq_eye_frac``. An eye can thus be
  narrowed at clk/4 alone, so that a training there fails while the clk/2
  codes stay good.
* ``Eye.place_centre(centre, ck_div, cycle)`` moves the insertion offset so
  that the common window at deskew 16 is centred at the given strobe code.

Drift and temperature
~~~~~~~~~~~~~~~~~~~~~

Drift counts from ``Eye.drift_start``, the PHY cycle at which it starts.
A test can instead give ``Eye.drift_plan``, a list of ``(cycle, sign)`` from
which the drift runs up (+1), stops (0) or runs down (-1). The eye then
moves by the whole taps of the signed distance travelled, rounded towards
zero, so after a reversal it steps back as the drift recrosses each whole
tap.
``Eye.set_temperature(code)`` gives the eye the sensor code, and the first
code it sees becomes ``code0``. With ``Eye.temp_curve`` set, the sensor term
is ``curve(code) - curve(code0)`` instead of the linear coefficient, so a test
can drive the eye with the same curve it loads into the predictor.

Checks
------

The model fails the test at the first violation (``raise_on_error``) and
keeps every violation in ``errors``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule
   * - One CS# at a time
     - never both CS# low
   * - CK only under CS#
     - ``ck_en`` only while exactly one CS# is low
   * - Period spacing
     - ``ck_en`` never before the previous period has ended
   * - Burst timing
     - first ``ck_en`` exactly one cycle after CS# falls (or none, for a
       wake pulse), periods back to back, and CS# rising in the cycle after
       the last period ends. A burst cut by reset may end inside a period
       or inside its CA phase. With the page of the CS known, a linear read
       whose clocked beats reach the last byte of its page may leave a
       period slot empty with CS# low (a held period) while one of its words
       is in flight, and in the two cycles after its last word came back
   * - Read page
     - with the page of the CS known and strict timing on, a linear read
       reads a byte past its page only in the second beat of a period whose
       first beat read the last byte of the page
   * - Pause after a lead
     - with the page of the CS known and strict timing on, a linear read that
       starts at least a resume lead (see Read bursts in the
       transaction-level model) before its page end holds no period while its
       device, paused right after the first data beat, has not brought its
       second byte
   * - CS# limit
     - CS# low for at most the committed ``CS_MAX`` cycles
   * - CS# high minimum
     - CS# high for at least the ``HMIN`` of the CS that ended the previous
       burst
   * - First burst after reset
     - CS# falls no earlier than 31 cycles after reset ends. The model takes
       the end of reset as two cycles after it first sees ``rst_n`` high and
       allows one cycle of slack for the synchronizer
   * - Codes and ratio
     - ``strobe_code``, ``deskew_code`` and ``ck_div`` change only in a cycle
       where both CS# are high, were high in the cycle before, and no word is
       in flight
   * - Reset
     - both CS# high and ``ck_en`` low while ``rst_n`` is low
   * - Sleep
     - no period to a device in deep power-down or hybrid sleep, or before
       its wake time has ended
   * - Bus direction
     - ``dq_oe`` high and ``rwds_oe`` low in CA periods, ``rwds_oe`` low in
       latency, ``dq_oe`` and ``rwds_oe`` high in write data, both low in read
       latency and read data, ``dq_oe`` high in a register data period
   * - Commands
     - a known command byte, CA beat 5 zero, at least three CA periods, a
       register write with exactly one data period, valid register values.
       The period counts do not apply to a burst cut by reset
   * - Unknown values
     - no X or Z on ``cs_n``, ``ck_en``, ``ck_div`` or the codes outside reset

While ``rst_n`` is low the model also expects ``ck_div``, ``dq_oe`` and
``rwds_oe`` low, strobe code 0 and every deskew code 16. A difference there is
kept in ``reset_value_errors`` instead of failing the test at once, and the
reset tests check that list.

Two further checks are off by default and are turned on by the tests that
need them:

* Strobe distance. At the end of every read and write burst outside reset,
  the model takes the burst's strobe code and the centre of the common
  window of all DQs with the burst's deskew codes, at the cycle the burst
  started. The drift, the sensor's shift and any step are all taken as they
  stood at that cycle, since the codes cannot move inside a burst. ``strobe_worst`` keeps the largest distance per CS and
  ``strobe_checked`` counts the bursts. With ``strobe_limit`` set, a burst
  farther than the limit fails the test, or is kept in ``strobe_misses``
  when ``strobe_defer`` is set.
* Probe return. With ``check_probe_return`` set, a CS# fall while the word of
  the last pattern read is still to be returned is a violation.

Every write reaching its device exactly once and in order is checked against
the write log. A test compares each device's log with the byte writes it
expects, in order (``PsramPhy.check_write_log``).

Knobs and measurements
----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Knob
     - Default
     - Meaning
   * - ``PsramPhy.rx_delay``
     - 4 to 10
     - receive delay in cycles
   * - ``PsramDevice.eye``
     - default eye
     - the device's ``Eye``. The harness takes ``"default"``, ``"strict"`` or
       one eye per CS when it is created
   * - ``PsramPhy.cs_max``, ``cs_hmin``
     - from commits
     - limits checked per local CS
   * - ``PsramPhy.page_lg``
     - from commits
     - page of each local CS as ``2^page_lg`` bytes (``set_page_lg``), None
       for no page, which allows no held period and no page check
   * - ``PsramPhy.strict_timing``
     - on
     - burst timing and read page checks
   * - ``PsramPhy.flush_on_reset``
     - on
     - drop words in flight while ``rst_n`` is low
   * - ``PsramPhy.reset_quiet``
     - 31
     - cycles from the end of reset to the first CS# fall
   * - ``PsramDevice.refresh_prob``
     - 0.25
     - collision probability in variable mode
   * - ``PsramDevice.force_collision``
     - empty
     - collision decisions for the next bursts
   * - ``PsramDevice.pause_prob``
     - 0
     - RWDS pause probability per read data beat
   * - ``PsramDevice.pause_len``
     - 1 to 6
     - pause length in beats
   * - ``PsramDevice.pause_plan``
     - none
     - ``(beats delivered, pause beats)`` of every read burst
   * - ``PsramDevice.no_rwds``
     - off
     - RWDS never toggles
   * - ``PsramDevice.pulse_min``, ``wake_time``
     - 64, 1000
     - wake pulse and wake time in cycles
   * - ``Eye.drift_period``, ``drift_sign``
     - 0, +1
     - cycles per tap of drift
   * - ``Eye.step_taps``
     - 0
     - eye step in taps
   * - ``Eye.temp_taps_per_code``
     - 1/16
     - eye shift per sensor code
   * - ``Eye.temp_curve``
     - none
     - eye shift in taps as a function of the sensor code
   * - ``Eye.drift_start``
     - 0
     - cycle at which drift starts
   * - ``Eye.drift_plan``
     - none
     - ``(cycle, sign)`` changes of the drift direction
   * - ``Eye.edges``
     - ``"flat"``
     - kind of noisy zone, ``"flat"`` or ``"jitter"`` (``set_edges``)
   * - ``PsramDevice.dpd_unknown``
     - off
     - bytes lost in deep power-down read random values
   * - ``PsramDevice.collide_after_wake``
     - off
     - collision on the first access after each wake
   * - ``PsramPhy.strobe_limit``, ``strobe_defer``
     - none, off
     - strobe distance check in taps, and keep misses instead of failing
   * - ``PsramPhy.check_probe_return``
     - off
     - no CS# fall while a pattern-read word is pending

Each PHY keeps the counters ``cycles``, ``ck_periods``, ``data_periods``,
``cs_low_cycles`` and ``ck_en_cycles`` and one summary per burst (CS, start
and end cycle, CS# low cycles, periods, command, word address, collision,
data periods, held periods, bytes read and written, the CS# high minimum in force after
it, and the cycle its last word was returned). The harness takes differences
of these around a stretch of traffic (``snapshot`` and ``since``).

``PsramPhy.channel_time(burst, next_start)`` is the channel time of a burst
as the interface specification counts it for the probe allowance: from its
CS# fall until CS# has been high for ``max(HMIN, 1)`` cycles and the burst's
last word was returned at least 5 cycles earlier, or until the next CS# fall
of the channel when that comes first. ``HMIN`` is the high minimum of the
burst's own CS. The drift tests count every probe at this cost.

Three helpers serve the training and drift tests. ``pattern_reads(cs)``
returns the pattern-read bursts of a CS. ``live_codes(cs)`` returns the codes
and ratio of its last read or write burst, which carry its live codes.
``check_centred(cs)`` fails unless every DQ samples within a tolerance of its
eye centre with those codes. The default tolerance is one tap plus half the
random zone, because an edge found inside that zone moves the centre a
trainer computes by up to half of it.

Harness
-------

The harness plays firmware the way the interface specification asks for it.
``bring_up`` starts the clock and the models, resets the block, programs the
template table and commits one configuration per CS. A commit with
``COMMIT.SEND`` writes the device CFG register, so an enabled device is always
reconfigured that way.

MNT is accepted only for a disabled CS without a pending commit. The harness
therefore puts an enabled device to sleep by committing ``EN`` = 0 first,
which drains its queue, and then sends the entry sequence through MNT. A wake
with ``configure_cs(wake=True)`` disables the CS the same way when needed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Call
     - Action
   * - ``configure_cs(cs, ...)``
     - write every shadow register and the live codes, commit, and tell the
       PHY model the CS# limit and high minimum
   * - ``disable_cs(cs)``
     - commit ``EN`` = 0 and keep the other settings
   * - ``sleep(cs, hybrid)``
     - ``disable_cs``, then deep power-down or hybrid sleep through MNT
   * - ``wake(cs)``
     - wake pulse through MNT, then wait for the device's wake time
   * - ``mnt(cs, kind, tmpl, error)``
     - one MNT write. With ``error`` it must get ``PSLVERR`` and leave
       ``BUSY`` clear
   * - ``commit(mask, send_mask, expect_refused)``
     - write ``COMMIT``, poll it, and check ``ERR.REFUSED``
   * - ``raw_read``, ``raw_write``
     - one AR, or one AW with its W beats, exactly as given, for bursts that
       cocotbext-axi will not build (reserved type, wide beats, bad WRAP,
       4 KB crossing)

The harness is also the temperature sensor. From the first clock cycle on,
and through every reset, it raises ``temp_valid`` for one cycle every 64
cycles (``sensor_period``) with its current code (512 at start) on
``temp_code``. ``set_temperature(code)`` moves every eye at once, but the
controller sees the new code only at the next reading, up to 64 cycles later,
and its prediction reaches the trackers at most 16 cycles after that.
``next_reading()`` waits for both. A test that drives the sensor itself calls
``stop_sensor()`` first. A test that only writes ``temp_code`` takes the
sensor over, because the harness stops at its next reading when the pin holds
a code it did not drive.

The mirror (``dv/env/mirror.py``) keeps the expected bytes of every device
and the byte writes each device must see. ``check_logs`` compares the device
write logs in order. With ``ordered=False`` only the order of the writes to
each byte counts, for tests whose writes do not overlap and may reach the
device in any order. ``incr_range`` gives the byte range of an INCR burst as
cocotbext-axi issues it, which ends with the last whole beat.

Device state in the transaction-level model
-------------------------------------------

The transaction-level model (``dv/model/tlm.py``) keeps its own power state
per device, built from the bursts its monitor sees on the PHY, so its checks
do not depend on the device model:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Entered by
   * - active
     - power-up
   * - unknown
     - reset of the controller, from active, because the controller cannot
       know the device state
   * - deep power-down, hybrid sleep
     - a register write of 1 or 2 to PWR
   * - waking
     - a CS# pulse without CK on a sleeping device, or on an unknown one
       with ``strict_wake``. The device is ready at the CS# rise plus its
       wake time

A burst with CK to a sleeping device, to a waking one before it is ready, or
with ``strict_wake`` to an unknown one is an error. A deep power-down returns
every byte of the device to its never-written contents. With
``forget_on_dpd`` those contents are unknown, and a read of a byte is checked
again only once a write to it has completed.

Read bursts in the transaction-level model
------------------------------------------

The monitor also takes the returned words from ``rx_valid`` and ``rwds_in``.
The word returned in cycle ``t`` belongs to the period sent in cycle
``t - RX``. The bench gives ``RX`` from the PHY model, and without it the
monitor measures it at the first burst. A word with no period that far back
is an error, except within 40 cycles of a reset or a monitor start, when
stale words may still return. The bytes a read brought are counted as the
controller counts them: from word ``CA + LAT`` on, one byte per RWDS level
change, with the level before that word taken as 0. The bytes run upward
from the burst's first byte, so the burst stopped at its first byte plus
that count.

When CS# falls, the monitor notes the device byte ranges that the
outstanding reads of the CS wait for. A system read waits for its byte
range, or for its wrap container. An XIP read waits for its whole lines,
and any XIP line that was asked for since reset, together with the two
lines after it, may be filled or prefetched at any time. A linear read
burst must start at a word that holds such a byte, or it must be the lead
of a resume:

* it starts a lead of ``2*ceil((RX + 3)/K) + 2`` bytes before its page end
  (``lead_bytes``), and never more than 128,
* one of the last eight linear reads of its CS stopped at a byte that lies
  past the burst's first word and inside the page, and a read waits for
  that byte.

A lead mostly reads bytes that its own read still waits for, and the rule
above then does not see it. A test that runs one read of a CS at a time
sets ``strict_resume``. A burst then resumes only the byte at which the
last linear read of its CS stopped, and only while that byte lies inside the
page and a read waits for it. A burst that starts ahead of that byte's word
is taken as its lead and must start at the lead, unless it starts at the
first word of a read that the last burst did not wait for, of an XIP line or
of a page, which a new piece may do. With several reads under way this is
left off, because a piece of another read that overlaps may start there
too.

With ``strict_resume`` the monitor also checks that a resume takes its
lead exactly when it must. A burst that starts at the word of the byte where
the last linear read of its CS stopped resumes that read when no split rule
could have ended a piece there. The byte then lies inside the page and
inside an outstanding read's range but not at its start, and the last burst
carried fewer bytes than the CS# limit allows. If that word lies less than a
lead from the page end, the burst is an error, unless it follows a resume
that brought no byte of its piece. A resume after such an empty resume
starts at its first missing byte's word, and a lead there is an error. When
the monitor cannot tell whether the last burst was a resume, it accepts
either start for the next one.

A lead burst that brings none of its piece's bytes leaves the stopping byte
in place for the next resume. A lead of a single word cannot be told from
the even byte of a piece that starts on an odd byte, so it is not checked.
The scoreboard counts the lead bursts in ``lead_bursts``.

Predictor tables
----------------

``dv/pred/pred_table.py`` computes the predictor tables for a curve of tap
offsets against the 10-bit sensor code, given as a NumPy expression of ``x``
or as a file of 1,024 values, and an acceptable error in taps. It writes the
APB address and value of every cell word and of all 64 segment entries, with
unused segments zeroed. The tests use its ``PredTable`` class directly.

Segmentation follows *Numerical Function Generators Using Edge-Valued Binary
Decision Diagrams*, section III, by recursive halving from the whole range.
Each segment gets a degree-2 Chebyshev least-squares fit over its codes,
converted to powers of ``d``. A segment of one code is a constant and one of
two codes a line. The segment is kept when the largest error on its codes is
within the acceptable error and its rounded coefficients fit the 18-bit
formats with no saturation of either Horner sum for any ``d`` in it.
Otherwise it is halved. We measure the error on the codes rather than bound
it from the derivative, since every code is known. More than 64 segments, or
a single code that still does not fit, is an error.

Rounding the coefficients costs at most ``2^-9 + 2^-10 + 2^-11`` taps at the
widest ``d``, and the evaluation may add one ULP (``2^-8`` taps). The tests
allow the curve error plus this sum.

The cascade follows section IV. For each block of eight codes the generator
lists the positions at which a new segment starts, and each distinct pattern
gets a rail, rail 0 being the unsplit block. Cell 1 holds the block's rail and
the index of the segment of its first code. Cell 2 holds, per rail and code
in the block, the index offset from that first segment. More than 32 patterns
is an error. The constructor then checks that the cascade gives the segment
of every code.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - ``PredTable`` method
     - Result
   * - ``segment_index(x)``
     - segment of each code through the two cells and the modulo-64 sum
   * - ``fixed(x)``
     - Q7.8 output of the integer Horner steps, bit for bit
   * - ``reference(x)``
     - float64 value of the rounded coefficients, in taps
   * - ``register_writes()``
     - ``(address, value)`` of every table word

Maintenance-slot protocol model
===============================

``model/mnt_slot.m`` is a Murphi model of the maintenance slot of one channel
with two CS, the smallest size at which every requester of the slot can meet
another. ``make model`` checks it with rumur next to the ordering models. The
target stays outside CI.

Each unit is a set of rules whose guards are the RTL's conditions, and one
rule is one step of one unit:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Modelled state and steps
   * - Power manager
     - handshake phases (run, drain, enter, sleep, exit), the power state of
       each CS with the reason of its wake, the op port that serves the lower
       CS first, and the verify turns of the channel
   * - Commit
     - wait, gate, drain, wake, send, apply, switch and check, with the
       three sleep crossings (a gated commit, a draining commit and a wake
       not yet started let go of their holds). In the gate step no new write
       chunk starts its data, and the commit waits until no started chunk is
       outside the queue before it holds the channel
   * - MNT port of the register block
     - one op at a time, the commit's template ahead of a firmware op, and
       ``BUSY``
   * - Slot arbiter
     - idle, offer and run, the priority order, eligibility under a block and
       ``tr_lock``, and the withdrawn offer
   * - Training engine
     - queued starts per CS, one job at a time (verify first, then a switch,
       then trainings), ``tr_hold``, ``tr_lock``, ``tr_block`` and
       ``tr_busy``. A ratio switch of CS 0 may fail, which clears ``VALID``
       before the commit ends, and a later training sets it again
   * - Tracker
     - one probe request for an enabled, awake CS, withdrawn under a block or
       a sleep cycle. It asks for the slot only while the probe allowance
       covers it (a flag that a free step sets and a taken probe clears), and
       the arbiter lets go of it in the cycle ``pm_close`` rises
   * - Reads
     - one system read or XIP fill, accepted, held at the decoder behind a
       commit's hold, refused there when its CS has lost ``EN`` or ``VALID``,
       queued, or running as a burst that starts between ops and waits while
       an offer is shown. ``AR`` stays open during a sleep cycle while a write
       is owed W data
   * - Write chunks
     - one chunk to CS 0 at a time: AW taken, first W beat taken (checked
       against ``EN`` and ``VALID``, and stopped while a commit gates the
       channel), data complete, queued and running. The chunk counts as
       started (``sp_wr_open``) from its first beat until it is queued
   * - Devices
     - awake, asleep or waking, changed by sleep templates and wake pulses
   * - SoC
     - the four-phase handshake, with ``pwr_req`` falling before ``pwr_ack``
       rises and rising again during the exit

Firmware and the SoC are free to act at any time within these rules:

* Firmware writes one commit at a time, and writes ``MNT`` only while
  ``BUSY`` is clear, for a disabled CS without a commit.
* A register template, through ``MNT`` or ``COMMIT.SEND``, goes only to a CS
  whose device firmware knows to be awake (``PWR_STATUS`` 0 and no sleep
  template sent through ``MNT`` since), or with the commit that enables the
  CS.
* A CS put to sleep through ``MNT`` gets an ``MNT`` wake before the commit
  that enables it.
* A CS is disabled only with no traffic outstanding to it, and no traffic is
  sent to it until that commit ends.
* The SoC keeps ``pwr_req`` high until the power manager has seen it.
* The system master sends every W beat it owes, but it may keep the rest of
  a started chunk until it has seen R data (a read answered with SLVERR
  counts). It issues reads at any time.

Checks
------

* No op reaches a sleeping or blocked CS. A traffic burst, pattern read or
  register write must find its device awake, and an op other than the power
  manager's own must not start while its CS is asleep, waiting for its wake
  pulse or in its wake time. A sleep template must find its device awake.
* A message that its receiver does not expect is an error: an op end with no
  op taken, a ``wake_done`` that no commit waits for, a template end outside
  the commit's send step, a verify or switch end that nobody requested, and
  the end of an ``MNT`` wake pulse in a power state other than awake,
  possibly asleep or an ``MNT`` wake time.
* A write chunk whose data started before the commit's gate rose must be in
  the queue when the commit applies, so it runs with the old settings. A
  chunk whose data had not started when the gate rose must not enter the
  queue before the commit ends.
* A read at its enqueue and a chunk at its first beat must not pass their
  ``VALID`` check on the codes of a failed ratio switch.
* Invariants: one op on the PHY at a time, traffic only to an enabled CS, no
  transaction outstanding while ``pwr_ack`` is high, no commit holding the
  channel while a CS enters sleep, training and verify reads only to an
  enabled CS, ``MNT`` ops only to a disabled CS, and no probe taken without
  the allowance or after ``pm_close`` rose.
* No deadlock (rumur's stuttering check).
* Liveness: from every state a state is reachable in which the commit has
  finished, and one in which the sleep cycle has finished. Rumur checks
  liveness in this form, so a hang is found but a cycle that only an unfair
  order of steps keeps going is not.
* Liveness and the stuttering check include the master that waits for R
  data in the middle of a chunk, so a read held while the commit waits for
  that chunk shows up as a commit that never finishes.
* Twenty-two cover points name the collisions the run must reach, for
  example a draining commit meeting ``pwr_req``, a ratio switch or an enable
  verify running in the entry drain, traffic held behind a commit in the
  entry drain, a probe offer meeting a block, an ``MNT`` op waiting behind a
  power-manager op, both CS waiting for their verify after a wake, both
  crossings of the handshake, a started chunk keeping the gate open, a
  master waiting for R data behind the gate and in the entry drain, a gated
  commit meeting ``pwr_req`` with a chunk started, and a chunk waiting for
  its first beat behind a failed ratio switch. A cover point never reached
  fails the run.

Size and result
---------------

At most three requests from firmware, the SoC and the system master (commits,
``MNT`` writes, training starts, ``pwr_req`` rises and write chunks) are made
between two quiet points, at which no commit, sleep cycle, job, slot op or
write is under way. Reads are not counted. The model starts with both CS
disabled, possibly asleep and asleep in fact, with VALID codes. The run
explores 3,995,617 states and fires 17.4 million rules in 137 s with two
threads, with no error and every cover point reached. Without the limit, the
model had more than 21 million states even without write chunks, and its
liveness pass had not ended after ten minutes, so ``make model`` keeps the
limit. For the same reason writes go to CS 0 only and only a switch of CS 0
can fail. With writes to both CS and failing switches of both CS the model had
7.9 million states and took 264 s, too close to the limit of ``model/run.sh``.
The model found no counterexample in the design.

Decisions
---------

* A step is atomic. A one-cycle pulse (op end, ``wake_done``, verify and
  switch done) reaches its receiver in the step that raises it. The RTL drops
  a pulse that its receiver does not wait for, and the model makes that an
  error instead.
* The commit's one-cycle hold state is part of its drain, and both let go of
  the hold when ``pm_close`` rises. The power manager's idle test seen in two
  cycles in a row is one test, and ``pwr_req`` is taken after its
  synchronizer.
* An offer whose CS becomes blocked may still be taken (design review DR-59).
  The RTL allows this for one cycle, the model until the offer is withdrawn.
  The power manager's op needs the slot, so such an op always runs before it.
* A first W beat taken in the cycle in which the gate rises is the order
  beat first, gate second. The RTL counts the chunk in ``sp_wr_open`` from
  the next cycle, which is the first one in which the gated commit reads it.
* A failed ratio switch clears ``VALID`` and ends the commit in one step,
  since the RTL ends it only once the clear has landed.
* A ratio switch always runs, as though the stored set of the new ratio were
  VALID when the live codes are not. Trainings other than a switch pass.
* The tracker withdraws a waiting probe of a CS in the step that disables the
  CS. The RTL does so a cycle later, long before firmware can reach the
  disabled CS through ``MNT``.
* The committed ``WAKE_TIME`` covers the device's own wake time, so the wake
  timer ends only once the device is awake. The wait for the predicted offset
  before a verify always ends and is one step.
* Both CS start with trained codes (VALID and TRACKED), so every wake is
  verified, and probes may run on every enabled, awake CS. A CS without such
  codes only skips reads. An enable that is not a ratio switch is verified
  while the CS's codes are VALID.
* A job makes any number of reads, one at a time through the slot. A failed
  verify and the training it starts only add reads.
* A training started during the entry drain runs before the entry ops, as in
  the RTL. The interface specification (Training, sleep, commits and
  maintenance) has it wait until the wake has ended instead.

What it leaves out
------------------

* The second channel, whose idle state the entry waits for as well.
* The commit's rule checks and refusal, commits pending for both CS at
  once, and the order in which pending commits are taken.
* More than one read and one write chunk at a time, writes to CS 1, chunks
  of one write, the order of W data across writes, the write buffer, the
  request register and the B response. A chunk refused at its first beat
  ends there, without the rest of its data.
* XIP lines, prefetch and their staleness, and the decode at AR and AW
  beyond the ``EN`` of the CS.
* A ratio switch of CS 1 that fails, a training that fails outside a switch,
  and ``TRACKED`` apart from ``VALID``.
* Reset, timeouts and cut reads, the contents of reads, codes, stored sets
  and predicted offsets, the tracker's timing (idle slot and starvation) and
  the CS# high minimum.
* The allowance's arithmetic, cap, bound and timing, the sequencer-idle take
  of a probe and the traffic hold in front of it. The allowance is one flag.
* The timing bounds of the entry and exit.
* More than three overlapping requests from firmware and the SoC.

Planted faults
--------------

``model/run.sh`` checks the model once as written and once with each fault
below. Each is a deliberate test fault, made by changing one constant in a
copy of the model. The target fails unless every faulty copy is caught. The
first is the hang that the sleep crossing of the commit avoids, the second
shows that the blocked-CS check can fire, and the last five show that the
checks of the write gate, of the master that waits for R data and of the
``VALID`` clear can fire.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Run
     - Deliberate test fault
     - Found as
   * - ``mnt_slot_drain_hold``
     - ``DRAIN_YIELD`` false: a draining commit keeps its hold when
       ``pm_close`` rises and applies only once the sleep cycle is over, the
       behaviour before the sleep crossing rule
     - deadlock. The commit takes the channel just before the power manager
       sees ``pwr_req``, drains, and waits for the sleep cycle to end, while
       the entry waits for the commit's hold
   * - ``mnt_slot_block_ignored``
     - ``BLOCK_ELIG`` false: the arbiter grants the slot to a training,
       ``MNT`` or probe request whose CS is blocked, and keeps such an offer
     - "op to a CS blocked by the power manager". An ``MNT`` wake pulse
       starts the wake time of a disabled CS, and an ``MNT`` register write
       to the same CS wins the slot inside it
   * - ``mnt_slot_close_ignored``
     - ``CLOSE_DROP`` false: the arbiter keeps a waiting probe when
       ``pm_close`` rises and leaves it to the tracker's withdrawal
     - "probe taken after pm_close"
   * - ``mnt_slot_gate_nowait``
     - ``GATE_WAIT`` false: the gated commit holds the channel without
       waiting for started chunks, the behaviour before the gate waited
     - "a chunk whose data started before the gate is still outside the
       queue at the apply"
   * - ``mnt_slot_first_open``
     - ``FIRST_STOP`` false: a first W beat is taken while the commit gates
       the channel
     - "a chunk started after the gate enters its queue before the commit
       ends"
   * - ``mnt_slot_gate_reads``
     - ``GATE_READS`` false: reads are held from the gate step on
     - liveness, "every commit finishes". The master keeps the rest of a
       started chunk for R data, its read is held, and the gate waits for
       the chunk
   * - ``mnt_slot_ar_closed``
     - ``AR_OWED`` false: ``AR`` closes on ``pm_close`` also while a write is
       owed W data
     - deadlock. The entry drain waits for the write, whose master waits for
       R data
   * - ``mnt_slot_fail_early``
     - ``FAIL_LANDED`` false: a failed ratio switch ends its commit before
       its ``VALID`` clear has landed
     - "traffic passes its VALID check on codes of a failed ratio switch"
