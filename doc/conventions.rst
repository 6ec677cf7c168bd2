Coding conventions
==================

The RTL is Verilog-2005 with assertions in bound SystemVerilog checkers. It is
written to be taped out: pipelined for 333 MHz at the ASAP7 slow corner, with
about one 32-bit add or one wide compare per stage, no loop that searches a
RAM and no divide on signals.

Files and modules
-----------------

* One module per file, named ``els_<name>.v`` after the module. A file is
  split into submodules past about 600 lines of logic.
* Port lists are non-ANSI: the port names in the module header, then
  the ``include`` of ``els_defs.vh`` and the declarations, so widths can use the
  shared localparams. The top level is the one exception and keeps an ANSI
  header with literal widths, because it is the integration boundary.
* One port or statement per line. Instances connect ports by name.
* Every file starts with a single sentence saying what the module is. Sections
  are marked by comments in capitals (``// READ PATH``).
* Files are formatted with ``verible-verilog-format`` and must pass
  ``verilator --lint-only -Wall`` and ``slang`` without warnings. A waiver is
  inline, next to its line, with a one-line reason.

Include files
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rtl/include/els_defs.vh``
     - bus widths, AXI encodings, topology, request and queue-entry widths,
       buffer sizes, op kinds, destinations and completion codes, per-CS
       configuration field widths, splitter constants, PHY widths, template
       table indices and ``TF_*`` field positions
   * - ``rtl/include/els_regmap.vh``
     - register offsets, field positions and reset values. The software
       header in ``sw/`` carries the same map
   * - ``rtl/include/els_sat.vh``
     - ``sat_fit``, the saturating narrowing of a signed value, and the
       widest value it takes. The tracker uses it for its drift term, loop
       sums and reported estimate

They are included inside module bodies, ``els_sat.vh`` after
``els_defs.vh``. The first two hold only localparams, and the third one
function and its width. A number used in more than one unit belongs in one of
them.

Names
-----

Signals carry the prefix of the unit that drives them. A signal between two
units therefore names its source (``sc_op_valid`` leaves the scheduler,
``sq_op_ready`` answers from the sequencer).

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Module
     - Prefix
     - Unit
   * - els_sys_port
     - sp\_
     - system AXI4 port
   * - els_xip_port
     - xp\_
     - XIP AXI4 port
   * - els_xip_buf
     - xb\_
     - XIP line buffer
   * - els_addr_dec
     - ad\_
     - address decoder
   * - els_regs
     - rg\_
     - register block
   * - els_tmpl
     - tt\_
     - template table
   * - els_chan
     - ch\_
     - channel wrapper
   * - els_sched
     - sc\_
     - scheduler
   * - els_split
     - sl\_
     - piece splitter
   * - els_seq
     - sq\_
     - command sequencer
   * - els_mnt_arb
     - ma\_
     - maintenance slot
   * - els_mnt_allow
     - al\_
     - probe allowance
   * - els_rdp
     - rp\_
     - read path
   * - els_wrp
     - wp\_
     - write path
   * - els_wbuf
     - wb\_
     - write buffer
   * - els_rbuf
     - rb\_
     - read buffer
   * - els_train
     - tr\_
     - training engine
   * - els_train_window
     - tw\_
     - window measurement of a training
   * - els_trk
     - dt\_
     - drift tracker
   * - els_pred
     - pd\_
     - drift predictor
   * - els_pwr
     - pm\_
     - power manager

Stage suffixes:

* ``_q`` a flop, ``_d`` its next value;
* ``_s1``, ``_s2`` and so on, the pipeline stage a value belongs to;
* ``_n`` an active-low signal.

Widths, fields and FSM states are named localparams. New names use whole words
(``count``, not ``cnt``), except loop indices and standard abbreviations.

Reset and clocks
----------------

* One clock, ``clk``. The external reset is released by ``els_rst_sync``, and
  every unit takes the synchronized reset on its ``rst_n`` port.
* Every control flop has an active-low asynchronous reset. Data-only flops
  and RAM contents may stay without reset when nothing reads them before they
  are written. Nothing relies on an initial value, and the RTL has no
  ``initial`` block.
* No port accepts a transfer while its logic is in reset: every READY and
  VALID output resets low.
* Clock gating only through ``els_clk_gate``, with ``dft_cg_enable`` on its
  ``test_en``. The enable is a flop output and rises one cycle before the
  gated logic is needed. Handshakes, queues, timers and registers stay on the
  free-running clock.
* Asynchronous inputs (``pwr_req``) pass through ``els_sync2``. Every other
  input is synchronous to ``clk``.
* RAMs only through ``els_ram_1r1w``, small FIFOs through ``els_fifo``.

Checkers
--------

The concurrent assertions of unit ``els_<unit>`` live in
``rtl/checkers/els_<unit>_chk.sv``: a checker module with the unit's ports as
inputs, and at the end of the file its bind, ``bind els_<unit> els_<unit>_chk
u_chk (.*);`` or the same with named connections. Every handshake, FIFO and
invariant has an assertion, named ``a_<what>``, and cover points are named
``c_<what>``. Assertions are disabled in reset. A property that is also proved
formally is written once more as a one-expression assertion for the proof.

File lists
----------

* ``rtl/els_psramc.f`` lists the shipped design: Verilog-2005 files only, in
  dependency order, with ``+incdir+include``.
* ``rtl/els_psramc_chk.f`` lists the checkers. Simulation compiles both.
* A test's file list is read with paths relative to its own folder (``-F``).
  Unit file lists pull in the unit, its submodules, the common wrappers and
  its checker.

Tests
-----

* Unit testbenches are in ``dv/unit/<unit>/`` and top-level tests in
  ``dv/tests/<group>/``. Each folder registers its tests in a ``tests.mk``
  fragment (``TESTS += name`` and ``name_TOP``, ``name_MODULE``,
  ``name_FLIST``, ``name_PYPATH``).
* Shared testbench code is in ``dv/env/``, and the two reference models and
  the tracker's loop model are in ``dv/model/``. Test inputs that the project
  writes would go in ``dv/tests/cases/`` and files taken from elsewhere in
  ``dv/tests/fixtures/``. There are none today, because every test builds its
  stimulus and expected values from its seed and the models, so neither
  folder exists.
* Every test is self-checking, has a fixed seed and a cycle watchdog, and
  takes its expected values from a model.
* A test that has passed keeps passing. A new test that fails stays in the
  suite and goes to the known-issues list of the verification plan.

Tools
-----

Everything that names the synthesis, place-and-route, simulation or
equivalence tools, or holds their commands, lives in ``tools/``. Other files
speak of synthesis, the router or the simulator. Timing constraints and
layout settings live in ``syn/`` and use OpenROAD's commands and variables.
