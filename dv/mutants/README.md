Mutants
=======

Each row of ``table.tsv`` changes one RTL line. ``run.py`` applies the row
to a copy of the tree under ``$BUILD/mutants/<id>`` and runs the row's test
in that copy. First it runs every test that the selected rows name once on
an unmutated copy (``$BUILD/mutants/baseline``, logs in
``$BUILD/mutants/baseline_<test>.log``), with the same settings, and fails
before any row if one of them fails other than on its checks listed in
``dv/known_issues.txt``. ``--baseline-only`` stops after that step. A row
counts as killed only when the simulation of its test fails on a check that
is not listed for that test (a ``FAIL`` line, an assertion, a mismatch or
the cycle watchdog), so a build error, a wall-clock time-out or a failure of
only a listed check is never a kill. The copy holds the tracked files and
the new ones not yet committed. Only the mutated module is linted, the
reference model (its unit driver and tool) is built once and copied into
every copy, and each test runs at its smallest size (``SMALL`` in
``run.py``), for example the ``ted`` test at N=32 only and the ``dmp`` test
on the 64QAM build only. The copies are built without coverage
(``COVERAGE=0``). A row may name several tests separated by commas, which
run in turn until one kills it. The CDC's rows run against ``cdc_scan``,
because ``cdc_os`` fails at N=128 and ``cdc_os_p64`` at the product size,
and ``cdc_fft`` holds neither ``dvk_cdc`` nor its offset tracker. M02 takes
the compensator out of the default build, and ``cdc_scan``'s testbench then
does not build because it probes that block, so M02 runs against ``cdc_os``
at N=32, where it passes. M23 removes the sample delay line of the build
without the compensator, and runs against ``cdc_bypass``, which builds
``dvk_cdc`` with CDC_EN = 0.

``--files`` and ``--match`` narrow a later draw to a path that no row covers,
and keep the order of the unit's shuffled pool. The first draw skipped wires
declared with their assignment, because the width of such a line may hold an
operator too. ``--wires`` takes them, mutated right of the ``=``, which the
TED's gear shift needed (M36, M37). M34 and M35 were drawn from the CPR's
pilot-aided files. M38 to M48 were drawn with ``--match`` for the CPR's
winner-jump flag, the MUP's decision-aided gain term and decision-quality
measure, and the control unit's decision-quality rules. M41 was retired with
its line when the DD gain term became one multiply-add after the output RAM,
and M49 was drawn on that multiply-add.

M50 to M61 were drawn with ``--files`` on the RTL that came after those
draws: the CDC's offset tracker, the control unit's configuration block, the
DMP's estimate, the CPR's input scale and the MUP's decision-quality lane and
tap step. Each draw has a ``--match`` that picks a line away from the parts
of those files that were still being changed. The tracker's rows run against
``cdc_bypass`` first, which is quicker than ``cdc_scan`` and holds the same
tracker. The MEQ and MUP rows run against ``eq_loop``, the checks of ``eq``
without its 64QAM convergence case, which fails (a listed known issue).

M35 runs against ``cpr_restart_slot``, the pilot-aided restarts next to a
slot end of ``cpr_pilot`` on their own (about three minutes).
The other CPR rows run against ``cpr``, ``cpr_restart`` and ``cpr_pilot`` in
turn, the three parts of the CPR unit test.

M57 sets the scale's close flag in a restart (``close_reg <= 1'b1``), so the
clock after a restart copies whatever the accumulators hold, often the
partial sums of the block that the restart broke off, into the closed sums.
It survived the CPR unit test and is equivalent, because the restart also clears the
load strobe. The next strobe comes 15 clocks after a closing beat, whose own
close reloads the closed sums six clocks after the beat (at SPC = 8), and a
restart in between clears the strobe again. The gain worked out from the
extra close is therefore never loaded.

.. code-block:: sh

   python3 dv/mutants/run.py                          # rows of the units in ci_units.txt
   python3 dv/mutants/run.py --ids M08 --units /dev/null
   python3 dv/mutants/run.py --ids M04 --test farrow --units /dev/null
   python3 dv/mutants/draw.py --add cpr:data          # one more row, drawn from the unit's pool
   python3 dv/mutants/draw.py --add cpr:control --files 'rtl/dvk_cpr_pa*.v'
   python3 dv/mutants/draw.py --add ted:data --match 'gear|_slow' --wires
   python3 dv/mutants/draw.py --add cdc:data --files rtl/dvk_cdc_ofs.v --match term_reg

Equivalent mutants
------------------

A mutant that no test can kill because it does not change the logic is
proved equivalent and listed in ``equivalent.txt`` with its proof, one line
per id. A survivor with neither a test nor a proof may be waived in
``waived.txt`` with its reason, and at most two rows may be. The proofs are in ``eqy/``, one
``.eqy`` per row, and each is run from the repository root:

.. code-block:: sh

   make -f dv/mutants/eqy/eqy.mk eqy-M11
   make -f dv/mutants/eqy/eqy.mk eqy        # every proof

The rule writes the mutated file to ``build/eqy/<id>/`` with
``eqy/mutate.py``, which finds the line the same way as the runner, and
compares it with the original module. It fails unless eqy reports PASS.
M30 is proved with Yosys's own equivalence passes (``eqy/M30.ys``, about five
minutes), because eqy's partitioning of the correlator's popcount trees did
not converge. The mutation adds one pass of a loop that only writes elements
past the declared arrays, which Verilog ignores.
M16 and M33 are proved the same way (M33 adds one pass of a pipeline loop
that writes past the end of its array).

M46 and M48 set a decision-quality flag in reset (the sequencer's collapse
flag and the control unit's sampled bad-measure flag). Reset also puts the
sequencer in IDLE, and it reads either flag only in EQ_DD and LOCKED, so the
flag is gone before it can matter. The two copies of the flag do differ in
every clock of reset, so their proofs leave it unmatched (``M46.blacklist``,
``M48.blacklist``) and prove the rest over two clocks.
M48's proof keeps the snapshot RAM a black box on both sides, which
``equiv_struct -icells`` pairs, because Yosys's SAT passes cannot take the
memory. The same script fails, as it must, on a copy of the control unit
with ``>=`` in place of ``>`` in the flag's compare.

M57's proof leaves the flag, the closed sums and the gain stages unmatched
(``M57.blacklist``) and proves every other signal in one clock. Yosys's
17-clock induction over the gain stages gave no result in 50 minutes, and
25 minutes without the symbol products and powers, so the 84 gain-register
bits are proved in two parts. The check in ``eqy/M57_close.sv`` proves with
``sat -tempinduct`` that both copies hold the same closed sums whenever a
gain load is five clocks away (``apply_pipe_reg[9]``), taking the first clock
as a restart. Its other checks carry a closing beat down the flag pipelines,
so that the induction closes in one clock and the proof takes about a minute.
The gain stages then turn equal sums into equal gains, because they are the
same five-clock pipeline without enables in both copies. That last step is
read from the RTL and not checked by the script. The proof runs at the
module's default size (SPC = 8). The same script fails on copies of the scale
whose restart does not clear the load strobe.

Retired rows
------------

A row leaves the table only when its line is gone or it does not build. It
then moves to ``retired.tsv`` with its reason, and ``draw.py --add`` draws a
row of the same unit and kind in its place, never from a retired line.
