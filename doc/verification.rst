Verification
============

The frame encoder is checked against one transaction-level reference model, the C
encoder in ``dv/model``. The model and the tests are written from the specification
(``encoder.rst``, ``interface.rst`` and ``design.rst``) without reading the RTL. Where a
test and the RTL disagree, the specification decides which one is fixed.

The model encodes the same input with the same decisions and gives the byte stream, the
reconstruction, a per-macroblock trace, the CPB trace and, on request, the contents of
every channel between the units for every macroblock (its stage traces). Its pieces are
reachable over DPI-C (``kul_dpi.svh``) for the unit testbenches.

Top-level cases
---------------

``tb_enc_top`` is a module-based SystemVerilog testbench around ``kul_enc_top`` with an
APB master, an AXI4 memory model (random latency, backpressure on every channel,
reordering across IDs, error injection, dropping outstanding transactions on reset),
AXI4 and APB protocol checkers and a cycle watchdog. It starts from random initial state.
A case file in ``dv/tests/cases`` names the picture size, the ffmpeg lavfi source and the
encoder settings, and ``scripts/run_case.sh`` runs it:

#. ffmpeg generates the NV12 input from the lavfi source.
#. The model encodes it, and the testbench loads it into memory, programs the registers,
   pushes one command per picture, drains the bitstream ring and reads back every
   reconstruction from the macroblock-column layout.
#. The case passes when the byte stream equals the model's, the reconstruction equals
   the model's, ffmpeg's decoder output equals the reconstruction, no start code is
   emulated in any NAL payload (``kul_stream_check``), and the testbench's own CPB
   checker, which works from the received bytes alone, sees no underflow or overflow.

With ``KUL_STAGES=1`` the stage monitor (``kul_stage_monitor``) compares every channel
between the units with the model's stage traces and names the first unit that
diverges, with the picture, the macroblock and the field.

Unit testbenches
----------------

Each unit has a testbench in ``dv/unit/<unit>``, run by ``make unit U=<unit>``. The
expected values come from the model's DPI-C functions or from an implementation of the
standard inside the testbench. Each prints one ``TEST`` line per case.

Checks that run in CI
---------------------

``make ci`` runs lint, elaboration, every entry of ``dv/tests/tests.list`` and the mutants
of the units whose own tests pass. A test that cannot run is a failure. Entries marked
``known`` stand in the known-issues list of the README; they run and are reported, and
are not counted.

Mutants
-------

``dv/mutants/table.tsv`` lists one-line faults planted on purpose to measure the tests.
They are deliberate test bugs. ``scripts/mutants.sh run`` applies each to a copy of the
repository, never to the product, and runs the unit test named in its row. A mutant is
killed when that test fails or its watchdog fires. A mutant that does not build counts
as no kill. The rows were drawn once with ``shuf`` over the RTL lines of all units that
contain an operator of the fixed list in the script, half on control lines and half on
data lines, and later draws only add rows.

Not yet run
-----------

Line and branch coverage, the SymbiYosys proofs of the formal target and the layout
target are not part of the per-landing run yet.
