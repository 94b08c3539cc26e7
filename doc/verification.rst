Uster-WMMSE verification
========================

The block is verified at two levels. Each unit has its own cocotb testbench, which drives the
unit's ports and compares its results with a Python model of the unit. The top-level testbenches
drive ``ust_top`` through its AXI4-Lite and AXI4 ports only, run whole jobs from memory, and
compare every completion, record and emitted precoder with the reference model of the interface
specification run in float64, within the bounds given in its section Verification tolerances.
SystemVerilog checkers are bound into the units and stop the simulation on a protocol or
invariant violation. Every testbench runs in the simulator for regression, and all but
``test_review``, ``test_order``, ``test_range``, ``test_range_user``, ``test_range_solver``,
``test_chol_review``, ``test_chol_timing`` and the two store tests of ``test_closure`` also run
in Verilator for coverage.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - design under test
     - builds
   * - ``test_top``
     - ``ust_top``
     - large and small (coverage: small)
   * - ``test_system``
     - ``ust_top``
     - large and small (coverage: small)
   * - ``test_review``
     - ``ust_top``
     - large, and small for ``test_hv_utilization`` (not in the coverage run)
   * - ``test_closure``
     - ``ust_top``
     - large, and small for all but the two store tests (coverage: small)
   * - ``test_range``
     - ``ust_top``
     - large and small (not in the coverage run)
   * - ``test_range_user``
     - ``ust_top``
     - large and small (not in the coverage run)
   * - ``test_range_solver``
     - ``ust_top``
     - large and small (not in the coverage run)
   * - ``test_order``
     - ``ust_top``
     - large (not in the coverage run)
   * - ``test_cover_top``
     - ``ust_top``
     - small (coverage run only)
   * - ``test_ctl``
     - ``ust_ctl``
     - large and small
   * - ``test_dma``
     - ``ust_dma``
     - large and small
   * - ``test_mem``
     - ``ust_mem``
     - large and small
   * - ``test_ram``
     - RAM wrappers and macro models
     - one configuration of each wrapper
   * - ``test_mac``
     - ``ust_mac``
     - large and small
   * - ``test_user``
     - ``ust_user``
     - large and small
   * - ``test_pwr``
     - ``ust_pwr``
     - large and small
   * - ``test_chol``
     - ``ust_chol``
     - large and small
   * - ``test_chol_review``
     - ``ust_chol``, slot storage from random state
     - large and small (not in the coverage run)
   * - ``test_chol_timing``
     - ``ust_chol``
     - large and small (not in the coverage run)
   * - ``test_lib``
     - arithmetic library
     - large

The top-level benches of the precoder (``dv/top/ust_bench.py``) and of the engine
(``dv/jev/jev_bench.py``) take the register offsets, reset, register reads and writes, memory
stalls and the AXI memory model that logs writes and answers SLVERR on chosen ranges from one
module, ``dv/model/port_bench.py``. The engine's memory model adds its check of bytes whose
strobe is off.

Reference model and checker
---------------------------

The reference model (``dv/model``) runs a job as the interface specification describes it, in
float64, with G and V rounded to fp24 and B to the wide format where the block stores them. The
model's self-tests check its algebra without that rounding. For every job the model lists the
open decisions of the interface specification's section Verification tolerances, with the
operand, threshold and margin of each, and it reruns the job with any set of them taken the
other way. The top-level checker (``dv/top/ust_check.py``) first compares the block with the
model's own run. When they differ, it tries up to 256 branches, best first by the number of
leading sum-rates that agree with the block's, and passes the job when one branch matches within
the tolerances. The testbench log names the open decisions of each job and the branch that
matched.

A decision whose margin is zero is not open. This happens where the rates are exactly zero, as in
a job whose channel flushes whole on load, and the guard and the convergence test are then decided
as in exact arithmetic. The model holds the sums of squares in float64, which covers the extended
range, rounds the scale factor to the wide format and applies a factor outside the wide range in
two passes. The model tests ``test_scale_factor_rounded_to_wide``,
``test_scale_factor_outside_the_wide_range``, ``test_start_scaled_outside_the_wide_range``,
``test_search_norms_below_the_wide_range``, ``test_probe_norm_at_the_top_of_the_wide_range`` and
``test_zero_rates_open_no_stop`` pin these rules.

The model takes s_k of each user and iteration from the rule of the interface specification's
section Number formats (``user_shift``), with h_k read from the user's rows of HV computed in
float64 and rounded to the wide format, and a saturated part counted at exponent 128. The block
takes h_k from the HV it summed in wide arithmetic, so a part within an ulp of a power of two can
give an h_k one apart. Both shifts give the same results and differ only in the range of the values
held. The model measures each pivot of R'_k against the largest wide value times 2^2s_k, which is
the saturation of the scaled R'_k 2^-2s_k that the block factors, and holds a saturated pivot as an
infinity, so its reciprocal square root and the rest of its column are zero. It does not model the
saturation of the product that the user unit forms for a single-stream user's T_k, so
``test_range_user.test_lone_form_snr_and_inr_of_2_64`` checks from the model's run that this product
stays in range as the unit holds it. Nor does it model the flush of an entry of T_k below 2^-126
as the unit holds it, times 2^(s_k - a_k). ``test_user_shift`` pins s_k on chosen rows: zero rows,
parts that flush, each of the five terms setting it, saturated parts, a part that rounds up to a
power of two when held, and each pair of neighbouring terms tied and one apart.
``test_user_shift_properties`` draws 12,000 pairs of rows and noise power, one in three of them at
an end of the range (noise of 2^-126 or near the largest wide value, a part at the largest wide
value, saturated, at 2^-126 or flushed, or all parts zero). On every pair the scaled noise must
lie in [2^-126, 4). Where the first two terms set s_k the scaled parts must lie below 2^-3 and the
scaled diagonal below 5. Where the third sets it the scaled noise must lie at or above 2^-100 and
the largest square above 2^90 sigma_k^2, and every product of held scaled parts that flushes must
lie below 2^-26 of the scaled noise wherever neither of the last two terms sets s_k. Unless the
last term sets s_k, every finite scaled part must lie below 2^61 and the scaled diagonal below
2^127, and where it does s_k must be zero or above. ``test_strong_interference_held_in_range``
(interference near 2^16 against noise of 2^-90 and 2^-70, s_0 set by the third and by the row
term), ``test_smallest_noise_held_in_range`` (noise of 2^-126 with R'_0 near 2^108 and near
2^120, s_0 set by the fourth and by the last term, status 0) and
``test_saturated_scaled_pivot_sets_numeric`` (noise of 2^-126 with R'_0 itself above the wide
range, so s_0 = 0 and the pivots saturate) pin the saturation rule.

The top-level range tests first check on the model's run that the values the block holds lie
inside the wide range, so that the float64 model stands for the block. A scaled part of HV may lie
below 2^-126 only where every product it forms with the user's scaled parts, itself included, lies
below 2^-26 of the scaled noise power, and every product of scaled parts that flushes must lie
below that bound too. Entries of the scaled R'_k have no lower limit, since one that flushes lies
far below the scaled noise on its diagonal.

The model applies the saturation rule of the search to the elements of Y and X times 2^c and to
||Y||_F^2, ||X||_F^2 and p times 2^2c, as the solver holds them, and it forms the updated V as 2^c
G^H X before the scale check removes the factor. ``test_probe_norm_at_the_top_of_the_wide_range``
runs at six budgets from 2^-126 to 1.9 2^127, and ``test_budget_shift``,
``test_saturation_rule_follows_the_budget`` and ``test_update_removes_the_shift`` pin the shift and
its removal. When a search ends at mu = 0 with 0 < p(0) < 2^-64 P, the model runs probe 0 again at
c_0 from the exponent of p(0). That run solves the same A, so the model keeps the first run's X and
pivot and norm tests and reads only the saturation rule again, with Y, X and the norms times 2^c_0.
The updated V is then formed as 2^c_0 G^H X, and the scale check removes 2^c_0. The threshold is an
open decision with the rounding margin of p. The specification does not say what a saturated second
run gives, and the model then fails the search as at an infeasible final probe.
``test_second_run_of_probe_zero`` (a V of 2^-70 that flushes at c = -60 and is exact at c_0 = 70),
``test_second_run_threshold`` (p(0) at and below 2^-64 P for four budgets, and p(0) = 0) and
``test_second_run_saturates`` pin the rule.

The emitted V is compared as a whole and column by column. The checker's own tests in
``dv/top/test_check.py`` run under ``make model-test``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - what it shows
   * - ``test_model_output_passes``
     - the model's own results pass
   * - ``test_each_fault_is_caught``
     - a wrong tag, footprint, WSR, mu, n, stop bit, record word, power or V direction is
       refused, after every branch within the limit has been tried
   * - ``test_low_power_with_positive_mu_is_caught``
     - power below 0.97 P with mu > 0 is refused
   * - ``test_positive_mu_against_zero_is_caught``
     - a record with mu = 0.02 where the model's mu is zero is refused, in a job whose emitted
       power of 0.98 P leaves the 0.97 P floor silent. A nonzero value never lies within a relative
       tolerance of zero.
   * - ``test_rejected_job``, ``test_rejected_without_record``
     - rejected jobs with and without a record
   * - ``test_neighbouring_stop_is_accepted``
     - a guard stop on a near margin is accepted with the V and rates of that stop
   * - ``test_weak_columns_accepted_when_right``
     - a job whose weakest columns hold 1.1% and under 0.1% of the power passes
   * - ``test_weak_column_scaled_is_refused``
     - the 1.1% column scaled by 0.7 is refused by the column rule, while the whole-matrix
       distance stays within 5%
   * - ``test_columns_swapped_are_refused``
     - the two weakest columns swapped are refused on both columns

Coverage
--------

Line and branch coverage are counted by Verilator with ``--coverage-line``, which places a point
on every block, every arm of ``if`` and ``case`` and both arms of every ``?:``. A line is hit when
a point whose statement spans it was hit. A branch is one arm of an ``if``, ``case`` or ``?:``.
Points are summed over instances, builds and runs, so a line counts as hit when any instance of
its module reached it in any run. The requirement is at least 90% of the lines and 90% of the
branches of the RTL (every file under ``rtl``). The report also sets each unit against 90%.

``make coverage`` runs every test of ``test_top``, ``test_system`` and ``test_cover_top``, and the
status-bit and strobe tests of ``test_closure``, on the small build and every unit testbench on
the builds listed above. It merges the counts with ``verilator_coverage`` and prints the figures
per file, per unit and in total, the exclusions, the largest unhit groups and the cover points.
It fails when a run fails, a test fails or a figure cannot be computed. A figure below 90% or a
cover point not hit is printed as a miss. The exclusions are listed in
``dv/coverage/exclusions.txt``, each with its reason.

The Jacobi engine is measured the same way in runs of its own: every test of ``test_jev_top``
on one model, and the testbenches of ``ust_jang``, of the sweep core (``tb_jcore``, without
``test_order_every_size``) and of ``ust_jdma`` with ``ust_jctl``. Its figures count the files
under ``rtl/jev`` and are reported apart from the precoder's, per unit folder and in total,
against the same 90%. The library modules, RAM wrappers, FIFO, register block and burst generator
that it reuses are counted with the precoder. Its exclusions and cover points are listed in
``dv/coverage/exclusions_jev.txt`` and ``dv/coverage/cover_points_jev.txt``, and its status points
read the completion that the engine's testbench logs for every job.

Cover points are of three kinds. An RTL point is the innermost coverage point that holds one
named source line, for example the arm that sets ``NONMONOTONE`` in the sequencer. Only clocked
arms are used, because an arm of combinational logic is also taken while no job needs it. A
status point counts the top-level completions whose status word matches a mask. A test point is
a directed test whose assertions can only pass when the case occurred, and it is hit when that
test passed.

Mutants
-------

The mutants are deliberate test bugs: 30 one-line faults drawn once with ``shuf`` by
``dv/mutants/mutants.py draw`` and listed in ``dv/mutants/mutants.tsv`` with their old and new
text, the make target that must catch them and their status. The first draw left 14 of the 30
in control logic, so a later draw (``mutants.py draw --control 2 lib mac pwr ctl dma``, on a
seed of its own) added two rows on control lines, drawn in one ``shuf`` over the lines of those
units. Row 40, which drops the solver's saturation flag, was chosen rather than drawn and added
with ``mutants.py add FILE:LINE``, which applies the same fixed list of operators.

``make mutants`` runs every row of both tables. Each row other than a proved one is applied to
its own copy of the tree under ``build/mutants`` and its target is run. A caught row must fail
that target. A waived row is expected to survive, and one that is caught is reported as a stale
waiver without failing the run. At most two rows of a table are waived, each with its reason, and
a third fails the run. An open row is a known survivor (see the README's known issues), which is
run and reported but does not fail the run. A row whose line is gone or whose copy does not build
fails the run, and the table must then be corrected. Each table closes with a count line, for
example::

   mutants (precoder): 34 rows, 17 control: 26 caught, 8 proved equivalent, 0 waived (survived), 0 open; 0 failed

The Jacobi engine has 30 rows of its own in ``dv/mutants/mutants_jev.tsv``, drawn by
``mutants.py --block jev draw`` on a seed of its own from the folders of its units under
``rtl/jev``, with shares of 6 for ``ust_jang`` and ``ust_jrot``, 5 for ``ust_jctl`` and
``ust_jdma`` and 4 for ``ust_jout`` and ``ust_jseq``. The draw takes half of each share, rounded
up, from control lines where the unit has them, which gives 15 control rows of 30 (``ust_jang``
has only two control lines that the draw can take). Rows 21 to 23, control rows of the engine's
own copy of the register file, left the table when that file was removed in favour of the
precoder's ``ust_ctl_regs``. Their replacements, rows 32 to 34, were drawn by
``mutants.py --block jev draw --control 3 jctl jdma`` in one ``shuf`` over the control lines of
``ust_jctl`` and ``ust_jdma``, because ``ust_jctl`` had only two control lines left. All three
are caught by ``test-jdma``.
``ust_jmem`` has no share, because each of its lines that holds an operator of the list is a wire
declaration, which the draw leaves out. Shared modules that a unit's file list names from the
precoder's folders are left out of its lines. Each row names the test that reaches its unit:
``test-jang``, ``test-jrot`` for the sweep core, ``test-jdma`` for ``ust_jdma`` and ``ust_jctl``,
and ``test-jev`` for ``ust_jout``, which has no testbench of its own. The engine's rows run on
copies under ``build/mutants/jev-ID``, and its proofs live in ``dv/mutants/eqy_jev``.

A row whose fault no test can see is proved equivalent with eqy instead.
``dv/mutants/mutants.py prove ID`` runs ``dv/mutants/eqy/ID.eqy`` on a copy of the RTL and a
mutated copy, through the SymbiYosys strategy (k-induction, or property-directed reachability
where the row says so), together with the row's other jobs
(``ID_*.eqy`` and ``ID_*.sby``). ``make mutants`` runs the proof of every proved row, and a proved
row passes only if every one of its jobs passes. It also runs the jobs of an open row that has
``ID.eqy`` and reports their outcome. A proof takes minutes, so the proofs start before the test
runs, the longest first, and take their jobs from the same pool as the test runs.
``make mutants-prove`` runs the proofs of the proved rows of both tables alone.

A proof covers the outputs of a module that encloses the fault. Where the design holds an
assumption at that module's ports, a proof wrapper in ``dv/mutants/eqy`` drops or replaces every
input that breaks it, so the proof covers every input sequence that meets it.

.. list-table::
   :header-rows: 1

   * - row
     - module and build
     - assumption at its ports
     - outputs compared
     - result
   * - 5
     - ``ust_mem_region``, GRAM region of the large build
     - every enabled lane b addresses an element (r, c) with r < L_max, c < L_max and
       r + c = b, as ``bank_ok`` of ``ust_mem_addr`` gives, and the second read port is tied
       off as in ``ust_mem``
     - ``rd0_data``, on the lanes read in the cycle before
     - proved
   * - 6
     - ``ust_mem`` of the large build, with the blocks below it kept as black boxes
     - none, with reset free in every cycle
     - all, and every input of the blocks below
     - proved
   * - 10
     - ``ust_mac_seq`` of the large build
     - none
     - all, with ``mac_mems_minor`` compared only while ``mac_mems_req`` is high
     - proved
   * - 30, 31
     - ``ust_chol_slots`` (30 with each RAM proved as a module of its own, 31 with its RAMs
       flattened in), on a build of four rows
     - none
     - all
     - proved
   * - 32
     - ``ust_chol`` of the large build, with the blocks below it kept as black boxes
     - none
     - all
     - proved
   * - 12
     - ``ust_mac_drain``, large build, and at its own ports in the small build
     - ``ctl_job_l`` is at most L_max in the cycle after a drain step (``mac_drn_valid`` high
       and ``mac_drain_init`` low). Two proofs from reset hold it: the drain steps only while
       ``ust_mac`` is busy, and ``ust_ctl`` keeps ``ctl_job_l`` at most L_max while the array is
       busy. The small build needs no assumption.
     - all, with ``mac_memw_wdata`` compared on the lanes that the drain's mask writes
     - proved
   * - 37
     - ``ust_dma_load``, both builds
     - none
     - all, with ``dma_mem_wdata`` compared on the lanes that the load's mask writes, and the
       mask and data registers left unmatched
     - proved

The engine's proved rows run ``dv/mutants/eqy_jev/ID.eqy`` through ``mutants.py --block jev
prove ID`` in the same way.

.. list-table::
   :header-rows: 1

   * - engine row
     - module
     - assumption at its ports
     - outputs compared
     - result
   * - 1
     - ``ust_jang``, with the arithmetic blocks below it kept as black boxes
     - none
     - all, with ``jang_sig_col`` compared only with ``jang_sig_valid``, and the tag and valid
       outputs from cycle 34 on
     - proved
   * - 4
     - ``ust_jang_onep``, with the mantissa product kept as a black box
     - a nonzero product of a and a positive b has an exponent sum of at least 207, so the shift
       of the product is at most 63. ``ust_jang`` gives a = d_norm and b = 1/sqrt(e), with the
       largest of d and the parts of gamma scaled to [1, 2) and e in [1, 36), so the bound holds
       while d is at most 2^44 below the largest part of gamma. For a Gram entry the gap is at
       most about 2^26, because a nonzero beta - alpha is at least one unit in the last place of
       the smaller of alpha and beta, while ``|gamma| <= sqrt(alpha beta)`` within rounding
       (read, not proved).
     - all
     - proved
   * - 15
     - ``ust_jrot_gram``, with its dot products, combines and rounding replaced on both sides by
       stand-ins that keep their ports and latencies and pass on which input beats a result was
       made from
     - columns of one or two slices whose beats come in order, any number of cycles apart, with
       a new column after each reset, a column shape that changes only at a column boundary
       while the unit is not busy, and a unit that starts from reset
     - all, from the first reset on, with the results compared only with their valid
     - proved

Each proved job was also run on a copy made to fail (a mutant that changes a lane the mask writes,
a proof without the rule it rests on, for row 6 trackers that reset to one, for row 10 a request
that resets high, for rows 30 and 31 a default read enable that is also high, an owned slot's read
address inverted or a RAM read register that loads with its enable low, for engine row 4 the bound lowered to 206, and for engine
row 15 the slice-0 register loaded from slice 1, the half register also loaded between beats, the
dot-product valid pipe left out of reset, results compared from cycle 0, a one-slice result taken
from the slice-0 register, or a column shape free at every column boundary), and each of those
runs reported the difference. The
row text in ``mutants.tsv`` names every such copy. Rows 5, 12 and 37 compare data only on the
lanes that a mask writes, and that ``ust_mem`` writes a lane and ``ust_mac_power`` sums it only
under its mask bit was read in the RTL, not proved. ``ust_ctl`` does present an L above L_max
while it retires a rejected job, so the assumption of row 12 cannot be widened to every cycle.
Row 10 compares the minor address field of the array's second read port only while its request is
high. That ``ust_mac`` and ``ust_top`` pass the field to ``ust_mem`` unchanged, and that ``ust_mem``
uses it only under that request, was read in the RTL, not proved.

Rows 6 and 10 change reset values. The SymbiYosys strategy turns each flop with an asynchronous
reset into one with a synchronous reset, and ``rst_n`` stays a free input, so reset can come in
any cycle. The register with the changed reset value, and the registers that carry its effect,
are left unmatched, so they sit in one partition with the outputs they drive. In row 6 that
partition holds both flag pipelines of the V trackers, and shows that the extra clear after reset
lands on a tracker that reset has left at zero, with no write in flight. Row 6 runs by
property-directed reachability, because k-induction took minutes on each wide read data register.
Rows 30 and 31 first try one step of induction on each partition and take five steps only where
one leaves a partition open.

Engine row 15 runs by property-directed reachability (``abc pdr``) with x-propagation off. Only
the ports of ``wrap_jgram`` are matched, so each side keeps its own column order and its own value
of every register that reset does not clear, from any initial state. The proof therefore holds
whatever the unit held when reset came, a column in flight among them. The stand-ins are pipelines
of the real latencies (seven cycles for a dot product, four for a combine and for the rounding)
that carry two bits of each beat in place of a value, so a result names the four beats it was made
from. They leave out the arithmetic and the exponents, which load under the same enables as the
sums. That each real block's result depends only on its inputs that many cycles before was read in
the RTL, not proved.

The wrapper mixes one-slice columns (half 0 and half 1 of slice 0, both with last set) with
two-slice columns (both halves of slice 0, then of slice 1, with last set on slice 1).
``gram_in_two`` takes a free value in any cycle at a column boundary in which ``gram_busy`` is low,
every cycle of reset among them, and holds otherwise. A beat in such a cycle enters with the new
value. ``ust_jrot`` derives the shape from the job's M, which ``ust_jctl`` loads only at the
descriptor read of a job, while the rotation unit is idle (read, not proved). The rule cannot be
widened to every column boundary. The shape does not travel with the beats. The unit reads its
input register of the shape at the slice combine and at the choice of sum, so a one-slice column
still in flight when the shape changes is taken through the slice combine with the slice-0
register, which the mutant overwrites in one-slice columns.

Each proof holds for the build it ran on. The facts that carry it to both builds were read in the
RTL, not proved. The GRAM region of the large build is the only region of either build with the
diagonal layout, and no other region uses the line that row 5 changes. Rows 6 and 10 change a
reset value. Rows 30 and 31 change the
read address of a slot that no probe owns, whose read enable is then low, and row 32 the default
pick of the retiring probe, which every finishing probe overwrites and which is used only with the
retire condition. None of these lines depends on the build constants.

Rows that left or changed
~~~~~~~~~~~~~~~~~~~~~~~~~

A row leaves a table only when its fault does not build or its line is gone, and a later draw
then adds a row under the next free number. A line is gone when no line of its file holds the
row's old text. The history of both tables was read from the first draw on, and every row that
left as caught was applied again to the RTL of the commit before the one that removed its line
and run against that commit's target, which first passed without the fault. Each of them is
still caught there. No row has come back into a table, because no row left as a survivor whose
fault can be put on a line of this RTL. The table below lists every row that left or whose fault
was moved.

.. list-table::
   :header-rows: 1

   * - block, row
     - line and fault
     - what happened
     - outcome
   * - precoder 1
     - ``ust_fp_rsqrt.v``, ``rsqrt_exp_norm = rsqrt_exp_s5 + 1;``, ``+`` to ``-``
     - Left before any outcome was recorded. Its line set the exponent in the normalization
       branch for an interpolated value of 2^30 or more, which no input reaches. The branch was
       removed from the RTL, and the table generator now checks that the value lies inside
       (2^29, 2^30) for every mantissa. No line of this RTL does that job, so the row cannot
       come back.
     - survives ``test-lib`` on the RTL it was drawn on, run for this record; equivalent there
       by an evaluation of the quadratic over every input in the widths of the RTL, not by a
       tool proof
   * - precoder 9
     - ``ust_mac.v``, generate loop header ``lane = lane + 1`` to ``lane - 1``
     - Left before any outcome was recorded, when the draw began to leave out loop headers. Its
       line still stands.
     - does not build (the loop never ends), on the RTL it was drawn on and on this RTL, so it
       stays out
   * - precoder 2
     - ``ust_fp_log2.v``, ``log_inner_s3 <= log_c1_s2 + log_quad_top;``, ``+`` to ``-``
     - line removed when the log2 multiplies were rebalanced, replaced by row 13
     - caught, and caught again
   * - precoder 19, 21
     - ``ust_dma.v``, the read-done term (``&&`` to ``||``) and the column select of a load
       (``!=`` to ``==``)
     - lines removed when the DMA was given independent read and write streams, replaced by
       rows 34 and 37
     - caught, and caught again
   * - precoder 24, 25 and the first row 34
     - three instructions of ``ust_user_prog.v`` (``|`` to ``&`` in their flags)
     - lines gone when the ROM address was widened and the program reworked, replaced by rows
       34, 35 and 36. The instruction of row 24 stood at a new address until a later rework
       removed it.
     - caught, and caught again
   * - precoder 29
     - ``ust_pwr.v``, the positive test of a wide value (``!=`` to ``==``)
     - function removed when the search moved to the extended range, replaced by row 42
     - caught, and caught again
   * - precoder 8
     - ``ust_mac_power.v``, the first-part select of the power accumulator (``==`` to ``!=``)
     - its line was removed when the selects were decoded a cycle ahead, and the same fault was
       put on the line that now forms the select
     - caught on the line as drawn and on its new line, both run again for this record
   * - precoder 28
     - ``ust_pwr.v``, the upper quarter point of the bracket (``+`` to ``-``)
     - its line was removed when the quarter point was split into a carry-save row and one add,
       and the same fault was put on the line that now sets the probe
     - caught on the line as drawn and on its new line, both run again for this record
   * - precoder 34, 37
     - ``ust_dma_load.v``
     - drawn as rows 34 and 35 beside a parallel draw that used the same numbers, and numbered
       34 and 37 when the two were joined; rows 18, 20, 34 and 37 moved with their unchanged
       text from ``ust_dma.v`` to the files of its two streams
     - unchanged
   * - engine 10
     - ``ust_jout_acc.v``, ``aligned(acc_sigma_f, acc_base, 1'b1)``, ``1'b1`` to ``1'b0``
     - line removed when the bump select of the prefix sums moved behind its adds, replaced by
       row 31
     - caught, and caught again
   * - engine 21 to 23
     - ``ust_jctl_regs.v``, three control lines
     - file removed when the engine took the precoder's register block, replaced by rows 32 to 34
     - caught, and caught again (row 23 by the checker property that holds write ready low in
       reset, with every test passing)
   * - engine 24
     - ``ust_jctl_seq.v``
     - its test changed from ``test-jdma``, which it survived, to ``test-jev``
     - caught by ``test-jev``

Rows 8 and 28 kept their status when their fault moved, with no run on the new line until the
runs for this record. Every row that was ever waived or open is still in its table. Precoder rows
6 and 10, once waived, and row 30, once open, are now proved equivalent, as is engine row 15, once
open. Engine rows 20 and 25 are still waived.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal`` on units of the small build. The queue
and the completion FIFO, the register port and sequencer of ``ust_ctl`` (push refusal, levels,
order of descriptors and completions) and the burst generator of ``ust_dma`` (burst shape,
coverage of a command, progress under a fair memory) are proved by induction. The whole
``ust_dma`` is proved only to depths 21, 18 and 18 (reads, writes and both streams at once), and
the slot ownership of ``ust_mac`` to depth 34. For the engine, the queue and completion FIFO, the
job sequencer of ``ust_jctl``, the W burst lengths of ``ust_jdma`` (one WLAST a burst, no W beat
beyond the beats of the addresses shown and none owed once W is closed), the load converter of
``ust_jdma`` (the library's block-floating conversion, one cycle later) and the sweep sequencer
``ust_jseq`` (no read of a slice with a write in flight, no sweep pair issued without a rotation
returned for it) are proved by induction, the sweep sequencer at a build of 8 columns.
The library multiplier ``ust_fp_mul_split`` is proved by induction (depth 6) to give the result of
``ust_fp_mul`` whenever its cross copies equal the fractions of its operands.
``dv/formal/README.rst`` lists every property with its constraints, its planted faults and what
the proofs leave out.

Shared register block
---------------------

The engine's register port is the precoder's ``ust_ctl_regs``, which takes the QLEVEL and status
word widths, the ID value and the two build words as parameters. ``ust_ctl`` sets them from the
build header and ``ust_regs.vh``, and ``ust_jctl`` from ``ust_jev.vh``. When the engine's copy of
the file was removed, the new RTL (commit 88f6214) was proved equivalent to the revision before it
(0770b29) with Yosys. Each design was flattened on both sides with its memories mapped to flops and
its asynchronous resets made synchronous (``async2sync``). ``equiv_make`` then paired every port,
register and net of the same name, ``equiv_simple`` and ``equiv_induct`` proved each pair, and
``equiv_status -assert`` failed the job on any pair left unproven. Every named register has a
partner of the same name on the other side, so the outputs are proved equal in every cycle from any
state in which the paired registers agree, the reset state among them. The jobs ran from
``build/equiv-regs`` and are not kept in the repository.

.. list-table::
   :header-rows: 1

   * - design
     - pairs
     - result
   * - ``ust_ctl``, large build
     - 14,323
     - proved, 107 s
   * - ``ust_ctl``, small build
     - 10,426
     - proved, 45 s
   * - ``ust_jctl``
     - 5,291
     - proved, 9 s

The same jobs were run against copies made to fail, and each ended with pairs unproven:
``ust_ctl`` without its ``BUILD2`` word at the instance, ``ust_ctl`` with the completion bit of
``STATUS`` inverted (precoder mutant row 15), ``ust_jctl`` with the precoder's ID value, and
``ust_jctl`` with the status width left at the precoder's default. A copy of ``ust_jctl`` that
leaves the QLEVEL width at the precoder's default was proved equivalent, because the five-bit
level is then read zero-extended into the same six bits. Verilator's lint rejects that copy for
the width of its ``q_level`` connection.

Planted checker faults
----------------------

A checker property that no fault has made fail is not known to work, so the properties that the
regression never sees fail are shown to fail on deliberate test bugs. ``make checkers-planted``
(outside CI) applies each row of ``dv/checkers/planted.tsv`` to its own copy of the tree under
``build/planted``, never to the product, runs the make target and test that the row names, and
reads the failed assertions from the simulator's log. A row passes when the simulation fails,
the property named first is the first to fail, and every other property named also fails. Each
target and test is first run on an unmodified copy and must pass there, and a run that selects no
row fails. Some rows also drop the bind of another checker in their copy.
``test-planted-small`` runs ``dv/top/test_planted.py``, which holds the stimulus that a row
needs. It passes on the product and is not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 18 30

   * - row
     - deliberate test bug
     - test
     - failures, in order
   * - ``h_read_any_buffer``
     - ``ust_mem`` enables the row reads of both H buffers whenever ``mac_mema`` reads either
       of them
     - ``test-mem``, ``test_mem.test_random_traffic`` (large build)
     - ``a_h_one_port`` at 1,047.5 ns ("ust_mem: an H bank asked to read and write in one
       cycle"), no other checker. The test's own read check fails at 1,356.25 ns, on a
       ``mac_mems`` read of the other buffer that took the ``mac_mema`` address.
   * - ``rescale_done_early``
     - ``ust_mac`` ends a RESCALE once its last read is issued, without waiting for its writes
     - ``test-planted-small``, ``test_planted.test_rescale_ends_job``
     - ``a_done_all_drained``, ``a_idle_all_drained`` and ``a_idle_quiet`` of the array's
       checker at 9,991.25 ns, ``a_store_vexp_settled`` at 9,996.25 ns, ``a_store_vexp_sample``
       at 9,998.75 ns, then the memory checker's rule on V shared by the DMA and the array
   * - ``rescale_done_early_unbound``
     - as above, with the array checker's bind dropped from the copy
     - as above
     - ``a_store_vexp_settled`` first, then ``a_store_vexp_sample`` and the memory checker

In ``test_rescale_ends_job`` one iteration starts from a warm V below P and ends with mu > 0
(0.127 in the model), so the only RESCALE of the job is the last op before STORE_V. Its 32
column slices keep writes going past the store's start.

``a_h_one_port`` is reached alone only by a fault inside ``ust_mem``, after the decode of the
requests. A DMA write and an array read that meet in one H bank through the ports must address
one H buffer, which the memory checker's rule of one client per H buffer flags in the same
cycle.

No fault was found that reaches the store properties ahead of the array's checker, and the
reason was read in the RTL, not proved. A mac op ends at least two cycles after its last write
request, and STORE_V starts at least two cycles after the op that ends the job, so the store's
window (one cycle before its start to two cycles after) begins at least three cycles after the
last write. A write inside the window therefore comes after its op has ended, and the array's
idle rules flag it when it is issued. The DMA writes V only in the LOAD_V of a warm start, which
a SCALE op always follows. Checkers drive nothing into the design, so the copy without the bind
runs the same cycles as the copy with it, and shows that the store properties are then the first
to fail.

Test plan
---------

Registers and queue
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - reset values, ``ID``, ``BUILD`` and ``BUILD2``
     - ``test_top.test_registers``, ``test_ctl.test_reset_values``
     - line coverage of ``ust_ctl_regs``
   * - writes to read-only registers ignored with OKAY, undefined addresses answer SLVERR, a read
       of ``PUSH`` returns zero
     - ``test_top.test_registers``, ``test_ctl.test_access_rules``
     - branch coverage of ``ust_ctl_regs``
   * - partial ``wstrb`` writes only the enabled bytes
     - ``test_top.test_registers``, ``test_ctl.test_access_rules``
     - not measured
   * - a ``PUSH`` with partial ``wstrb`` takes the bytes whose strobe is off as zero (byte 0, 1 or
       3 off, each job run and checked), one with no strobe queues nothing and answers OKAY
     - ``test_closure.test_push_partial_strobes``
     - ``top_push_strobes``
   * - AW and W in either order or together
     - ``test_system.test_random_handshakes`` (random pauses on every register channel, and a
       check that writes with AW first, with W first and with both together all occurred)
     - not measured
   * - push refused when the queue holds 32 entries or the address is misaligned, ``ERROR`` bits
     - ``test_top.test_refused_pushes``, ``test_system.test_full_queue``,
       ``test_ctl.test_push_refused``
     - ``push_refused``, ``top_refused_pushes``
   * - push in the cycle the sequencer takes an entry from a full queue is refused
     - ``test_ctl.test_push_pop_collision``
     - ``push_pop_collision``
   * - hardware set and write of one to clear in one cycle leave the bit set, a read and a write
       in one cycle act write first for ``IRQ_STATUS`` and ``ERROR``
     - ``test_ctl.test_w1c_collision``
     - ``w1c_collision``
   * - a read of ``IRQ_STATUS`` in the cycle a completion sets the bit returns the value before
       the set. The read is swept over seven cycles around the completion, and the test fails
       unless one read acts in the completion's cycle.
     - ``test_ctl.test_irq_read_collision``
     - ``irq_read_collision``
   * - ``irq`` when a write of ``IRQ_EN`` = 0, or of one to ``IRQ_STATUS[0]`` with the bit clear
       and with it set, acts around the cycle in which a completion sets ``IRQ_STATUS[0]``. Each
       write is swept over seven cycles, and one of each kind must act in the completion's cycle.
       ``irq`` is compared in every cycle with ``IRQ_STATUS[0]`` and ``IRQ_EN[0]``, each of which
       takes a write or a completion from the cycle after it acts, and every change of ``irq``
       must fall in the time step of a rising clock edge. A zero-delay simulation cannot show a
       pulse, so the test checks the rule and its timing only. It also passes on the register
       block of commit 7dd0517, before ``irq`` was driven from a register.
     - ``test_ctl.test_irq_write_collision``
     - ``irq_write_collision``
   * - a read of ``STATUS`` or ``QLEVEL`` shows the queue before the pushes and takes of its cycle:
       a push onto 0 and onto 31 entries, the take of a lone entry by the idle sequencer, the take
       of the head at 1 and at 32 entries while a job runs, and a push and a take in one cycle.
       Each read is swept over the event and at least one must act in its cycle. The busy bit
       is compared only at reads more than one cycle from a take or a completion.
     - ``test_ctl.test_level_read_collision``
     - ``level_read_collision``
   * - ``ENABLE`` cleared in the cycle the sequencer takes an entry does not stop that entry. The
       clear is swept over five cycles around the take, the taken entry runs and completes,
       nothing is taken after the clear, and one clear must act in the take's cycle.
     - ``test_ctl.test_enable_clear_on_take``
     - ``enable_clear_on_take``
   * - ``COMP_POP`` read in the cycle a completion enters an empty FIFO returns not valid
     - ``test_ctl.test_comp_pop_race``
     - ``comp_pop_race``
   * - completion FIFO full, the next job holds its completion and none is lost
     - ``test_ctl.test_comp_full_wait``
     - ``comp_fifo_full_wait``
   * - ``irq`` follows ``IRQ_STATUS`` and ``IRQ_EN``, completions in push order
     - ``test_ctl.test_order_and_irq``, every ``test_top`` job
     - ``top_ok``
   * - ``ENABLE`` clear stops taking entries and lets the job in flight finish, ``QLEVEL``
     - ``test_ctl.test_enable_gating``, ``test_top.test_back_to_back``
     - ``enable_gating``
   * - next descriptor fetched and its H loaded while a job computes
     - ``test_ctl.test_prefetch``, ``test_dma.test_prefetch_loads``
     - not measured

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - ports quiet in reset, release two edges after ``rst_n`` rises, a request valid from the
       first cycle after is accepted
     - ``test_top.test_reset_mid_job``
     - ``top_reset_mid_job``
   * - reset drops the job in flight, no record or completion follows, the next job runs clean
     - ``test_top.test_reset_mid_job``, ``test_ctl.test_reset_mid_job``
     - ``top_reset_mid_job``
   * - reset in mid-burst and in mid-operation of each unit but ``ust_mem``, whose testbench
       resets it only before traffic, and with both DMA streams busy
     - ``test_dma.test_reset_midway``, ``test_dma.test_reset_both_busy``,
       ``test_mac.test_reset_mid_op``, ``test_chol.test_reset_mid_probe``,
       ``test_chol.test_reset_mid_round``, ``test_pwr.test_reset_in_search``,
       ``test_user.test_reset_in_iteration``
     - reset arms in branch coverage
   * - reset during the multiplier search at the top level
     - ``test_review.test_reset_during_search`` (large build only). A job of ten rounds is reset
       100 cycles into its fifth round. The test reads the states of the sequencer and ``ust_pwr``
       in the cycle in which ``rst_n`` falls, and fails unless they show that round and no byte of
       the job has been written.
     - not measured

Descriptor and validation
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - each reject reason, lowest-numbered reason wins
     - ``test_ctl.test_rejects``
     - ``rejects_small``, ``rejects_large``
   * - a rejected job followed by a good job, at the top level (every reason from 1 to 15 but
       the reserved 6)
     - ``test_top.test_rejects_then_good``, ``test_top.test_backpressure`` (reason 1)
     - ``top_rejected``, ``top_reject_m`` to ``top_reject_v_addr``
   * - misaligned record address retires through the completion FIFO only
     - ``test_top.test_rejects_then_good``, ``test_ctl.test_rejects``
     - ``top_reject_rec_addr``
   * - a bad descriptor fetched while the job ahead loads its H
     - ``test_system.test_bad_behind_prefetch``
     - not measured

Memory port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - INCR bursts of full width, at most 16 beats, no 4 KB crossing, fixed ID and attributes
     - every ``test_dma`` and ``test_top`` test, with the DMA checker's assertions
     - not measured
   * - write strobes exactly on the bytes of V and the record, M = 4 to M_max and L = 1 to L_max
     - ``test_dma.test_store_v``, ``test_dma.test_record``, the write footprint of every
       ``test_top`` job
     - line coverage of ``ust_dma``
   * - descriptor, H, warm-start V, output V and record error responses, next job undisturbed
     - ``test_top.test_bus_errors``, ``test_system.test_bus_error_table``, ``test_dma.test_errors``,
       ``test_ctl.test_errors``
     - ``top_desc_error``, ``top_read_error``, ``top_write_error``, ``warm_v_read_error``
   * - AXI backpressure on every channel, eight bursts outstanding per direction
     - ``test_top.test_backpressure``, ``test_dma.test_outstanding``
     - ``top_backpressure``
   * - one beat a cycle without backpressure
     - ``test_dma.test_throughput``
     - not measured
   * - the running job's V store and record write are not held behind the next job's H read
       (the full-size H of the large build, 514 beats): the store's first AW and W beats come
       while R beats of that read still arrive, and the store completes while every R beat of
       that read is held back
     - ``test_closure.test_store_beside_prefetch``,
       ``test_closure.test_store_under_stalled_prefetch`` (large build only)
     - not measured
   * - bytes without a write strobe carry zero
     - every ``test_dma`` and ``test_top`` test, with the DMA checker's assertions
     - not measured
   * - descriptor and H reads beside V stores and records, with and without backpressure
     - ``test_dma.test_streams_together``, ``test_ctl.test_prefetch``
     - not measured
   * - reads in job order, a warm-start V read after every write response of every earlier job,
       and the bursts of each read against its footprint
     - ``test_order.test_reads_in_order_late_push``, ``test_order.test_reads_in_order_early_push``,
       ``test_order.test_warm_start_from_previous_output`` (large build only),
       ``test_dma.test_read_footprint``
     - not measured
   * - a V store, its record and its responses finish while every R beat of an H read is held
       back, and the store keeps its bound of S + 16 cycles beside stalled and streaming reads
     - ``test_dma.test_store_beside_stalled_read``
     - not measured
   * - an error response on one stream while the other runs clean sets only its own flag
     - ``test_dma.test_errors_one_stream``
     - not measured

Arithmetic
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - add, multiply and narrowing round to nearest even, underflow to +0, overflow to saturation,
       saturated operands, exact zero sums
     - ``test_lib.test_add``, ``test_lib.test_mul``, ``test_lib.test_narrow_widen``,
       ``test_mac.test_special_values``
     - branch coverage of ``ust_fp_add``, ``ust_fp_mul``, ``ust_fp_narrow``
   * - complex product and sum
     - ``test_lib.test_cmul``, ``test_lib.test_cadd``
     - not measured (no procedural code)
   * - reciprocal square root within 2 ulp, zero, negative and saturated inputs
     - ``test_lib.test_rsqrt``
     - branch coverage of ``ust_fp_rsqrt``
   * - the solver's reciprocal within 1 ulp beside its reciprocal square root within 2 ulp,
       in the extended format over the whole wide range, zero, negative and saturated inputs,
       and the reciprocal given a cycle ahead equal to the one that follows
     - ``test_lib.test_recip_rsqrt``
     - branch coverage of ``ust_fp_recip_rsqrt``
   * - fused multiply-subtract rounded once, with cancellation, far exponents, zero products and
       saturated operands
     - ``test_lib.test_fms``
     - branch coverage of ``ust_fp_fms``
   * - products, sums and complex products at the extended exponent, their flush and saturation
       at its ends, and the fused multiply-subtract with extended operands whose product lies
       outside the wide range
     - ``test_lib.test_mul_x``, ``test_lib.test_add_x``, ``test_lib.test_cmul_x``,
       ``test_lib.test_fms_x``
     - branch coverage of ``ust_fp_add``, ``ust_fp_mul``, ``ust_fp_fms``
   * - products of two extended operands, and the reciprocal square root of an extended operand
       within 2 ulp over every exponent, both agreeing with the wide units on widened operands
     - ``test_lib.test_mul_xx``, ``test_lib.test_rsqrt_x``
     - branch coverage of ``ust_fp_mul``, ``ust_fp_rsqrt``
   * - the reciprocal square root of x 4^k is exactly 2^-k times that of x, for k of both signs
       with x and x 4^k anywhere in the range and next to both of its ends, in the wide and the
       extended unit and for the root of the solver's reciprocal unit
     - ``test_lib.test_rsqrt_power_of_four``
     - not measured
   * - log2 within its bound
     - ``test_lib.test_log2``
     - branch coverage of ``ust_fp_log2``
   * - block-floating to fp24 and the emitted column format
     - ``test_lib.test_bf_converters``, ``test_dma.test_load_h``, ``test_dma.test_store_v``
     - branch coverage of ``ust_bf_to_fp``, ``ust_fp_to_bf``

Algorithm
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - matched-filter start scaled to P
     - ``test_top.test_uniform_jobs``, ``test_ctl.test_mf_job``, ``test_mac.test_mf_mixed_users``
     - ``top_ok``
   * - warm start, scaled only when its power exceeds P
     - ``test_top.test_uniform_jobs``, ``test_ctl.test_warm_job``, ``test_pwr.test_scale``
     - ``warm_start_load``
   * - start V whose power lies above the largest wide value, scaled to P: a warm V with column
       exponents of 66 (power near 2^134.7) and a matched filter of rows at 2^62 (power near
       2^128.4) with the noise raised by 2^124
     - ``test_range.test_start_power_above_range``
     - not measured
   * - scale factor outside the wide range, applied in two passes: a warm V near 2^120 against
       P = 2^-100 (factor near 2^-171), and a matched filter of rows near 2^-110 against P = 2^100
       (factor near 2^158) with the weights raised by 2^90. With weights near one the second job's
       ||X||_F^2 is near 2^196 at every probe, but the solver holds it times 2^2c = 2^-100, below
       2^-20 of the largest wide value, so the search runs and the job completes with n = 2 and
       mu > 0. The first job with its weights raised by 2^25 has the largest diagonal of B near
       1.9 of the largest wide value in iteration 1, so every probe is infeasible and the
       two-pass V_1 is emitted with ``SEARCH_FAIL``, ``MU0_INFEASIBLE`` and ``START_V``.
     - ``test_range.test_two_pass_scale``, ``test_range.test_norm_above_range_in_scaled_range``,
       ``test_range.test_two_pass_start_emitted_by_search_fail``
     - not measured
   * - HV, G, Gram and VX products over chosen sizes from the smallest to the build's full size,
       and random ops on random sizes
     - ``test_mac.test_hv_sizes``, ``test_mac.test_g_mixed_users``, ``test_mac.test_gram_sizes``,
       ``test_mac.test_vx_sizes``, ``test_mac.test_random_ops``
     - line coverage of ``ust_mac``
   * - RESCALE writes the V of SCALE and leaves ``mac_pv`` as it was
     - ``test_mac.test_rescale_sizes``, ``test_mac.test_job_sequence``, ``test_ctl.test_mf_job``
     - line coverage of ``ust_mac``
   * - mixed N_k and d_k, users stacked in order
     - ``test_top.test_mixed_jobs``, ``test_user.test_mixed_users``, ``test_mac.test_g_mixed_users``
     - ``top_ok``
   * - a single-antenna user beside two-stream users in one job
     - ``test_review.test_single_antenna_beside_two_stream``, ``test_review.test_case3_mixed``
       (large build only)
     - not measured
   * - layers equal to M, with a matched-filter and a warm start
     - ``test_top.test_corner_jobs``
     - not measured
   * - non-positive pivot of R'_k replaced by sigma_k^2, ``NUMERIC``
     - ``test_user.test_numeric_pivot``, ``test_closure.test_numeric_pivot`` (a user with two
       nearly parallel rows under four interfering layers, each received at 2^29 to 2^31 times its
       scaled noise. The rounding of the scaled R'_k puts its second pivot more than
       2^-24 R'[1, 1] below zero in every order of the terms, with the noise added first or last
       and with every reciprocal square root within 2 ulp. A second job, whose squares flushed
       before the rows were scaled, completes without ``NUMERIC``.)
     - ``numeric_flag``, ``top_numeric``, ``top_numeric_job``
   * - a pivot of the scaled R'_k above the largest wide value sets ``NUMERIC``: two interfering
       layers near 2^66 against a noise power of 2^-126, so R'_0 itself lies near 2^133, above the
       wide range, and the last term sets s_0 = 0. The user's rate is exactly zero, its layer is
       absent and its column of V is zero.
     - ``test_range_user.test_scaled_pivot_saturates_numeric`` (a user of one row and one of two
       rows, ``NUMERIC``, ``MU0_INFEASIBLE`` and ``SEARCH_FAIL`` compared exactly)
     - not measured
   * - R'_k far above 2^226 sigma_k^2 while inside the wide range: the same users with layers near
       2^54 and near 2^62 against a noise power of 2^-126, so R'_0 lies near 2^109 with s_0 near -6
       from the fourth term, and near 2^125 with s_0 = 0 from the last term. The jobs complete
       without ``NUMERIC`` and with a nonzero rate for that user.
     - ``test_range_user.test_smallest_noise_in_scaled_range`` (a user of one row and one of two
       rows at each level, the three bits compared exactly)
     - not measured
   * - interference 2^126 or more above the noise with R'_k in range: a noise power of 2^-120
       against two interfering layers near 2^16, so R'_k scaled by the noise term alone
       (R'_k 2^120) would lie above the wide range while R'_k is far from singular. The third term
       of the rule sets s_0, and the job completes without ``NUMERIC`` with a nonzero rate for
       that user.
     - ``test_range_user.test_strong_interference_in_scaled_range`` (a user of one row and one of
       two rows, the three bits compared exactly)
     - not measured
   * - a fixed job of two single-row users (M = 4, I = 1, R = 3, a matched-filter start, P = 1,
       sigma^2 = 0x022AAAAB, H = 16 [1 0 0 0; 1 1 0 0] written with row exponent 5), each user's
       interference 2^129 above its noise: status 0, WSR_1 = log2 10 and mu = 1.2275 in the
       model, V against the model
     - ``test_range_user.test_fixed_two_user_job``
     - not measured
   * - the same job with row exponent 61 (H = 2^60 [1 0 0 0; 1 1 0 0]) and sigma^2 = 0x052AAAAB
       (2^-115 / 3), so that each user's R'_k lies near 2^118.4 at the start, 2^235 above its
       noise, and the fourth term sets both s_k: status 0, WSR_1 = log2 10 and mu = 1.2275 in the
       model, V against the model
     - ``test_range_user.test_fixed_two_user_job_noise_2_235_below``
     - not measured
   * - interference near the noise beside a layer far above it (M = 4, K = 2, N = (1, 2),
       d = (1, 1), alpha = 1, sigma^2 = 1, a warm start, I = 1, R = 3, P = 8, H rows
       (0, 0, 2^60, 0), (0, 2^60, 2^60, 0) and (2^60, 0, 2^60, 0), warm V columns
       (0, 0, 11469 2^-74, 0) and (0, 2, 0, 0)). User 1 receives its own layer at 2^61 and user
       0's near 0.7, so the third term sets s_1 = 50 and the interference is held near
       0.7 2^-50. The model's T_1 must equal the closed form from the unscaled R'_1, with
       status 0, and the emitted V is compared with the model's.
     - ``test_range_user.test_interference_near_noise_beside_strong_layer``
     - not measured
   * - two and three single-row users drawn at 10 to 20 dB of P = 2^16 (M from 4 to 8), each
       noise power then lowered to 2^-129 of the interference that the user receives at the
       start, so the third term sets every s_k, with status 0 and n = 2
     - ``test_range_user.test_noise_far_below_interference`` (seeds 0 to 3 of each)
     - not measured
   * - the same drawn users with each noise power lowered to 2^-235 of the interference at the
       start, after the channel is raised by the power of two that puts the interference near
       2^118. In the model's runs every R'_k stays below 2^126 and every sigma_k^2 above 2^-125,
       and the fourth term sets every s_k, with status 0 and n = 2.
     - ``test_range_user.test_noise_2_235_below_interference`` (seeds 0 to 3 of each)
     - not measured
   * - a two-row user whose second row receives no interference at all (rows on distinct
       antennas, its own layer 10 dB above the noise there) while its first row receives
       interference 2^129 above the noise, so the second pivot of R'_0 is sigma_0^2 itself,
       with status 0 and n = 2
     - ``test_range_user.test_row_without_interference`` (seeds 0 to 2)
     - not measured
   * - a single-row user whose largest part's square lies 2^95, 2^135, 2^175 and 2^215 above its
       noise, beside a two-stream user at 10 dB, so the third term sets s_0 and the scaled rows and
       R'_0 reach about 2^58 and 2^115, with W_0 times the largest diagonal of R'_0 up to
       2^215.6 sigma_0^2. The jobs of a seed differ only by powers of two and by a noise power
       below half an ulp of every sum it enters, so the block must write the same record and V at
       every ratio.
     - ``test_range_user.test_third_term_sets_shift`` (seeds 0 and 1)
     - not measured
   * - the lone single-stream form at an SNR and an INR of 2^64 at the top level (K = 2,
       N = (1, 4), d = (1, 1), sigma^2 = 2, a warm V = [e_0 e_1] with P = 2, user 1's own layer on
       its rows 0 to 2 and user 0's layer on its row 3). p_3 W_1 lies near 2^130.6 unscaled and
       near 2^58.6 as the unit holds it, and the job completes without ``NUMERIC``.
     - ``test_range_user.test_lone_form_snr_and_inr_of_2_64`` (two draws of the phases)
     - not measured
   * - the lone single-stream form with a large weight at the top level, each job against the
       model with the status bits compared exactly. One user (N = d = 1, alpha = 1024,
       sigma^2 = 1, H = (1, 1, 1, 1), a matched-filter start, P = 2^118, I = 1, R = 3), so that
       HV = 2^60, W = 1 + 2^120, T = 32 and the third term sets s = 50, with status 0, mu = 0 and
       V_2 emitted. Two users on disjoint antennas (N = (2, 2), d = (2, 1), I = 2, R = 3), the
       second with alpha = 1.05e6 and W near 2^110 at P = 2^40, where the third term sets s_1,
       and with alpha = 2^80 and W near 2^86 at P = 2^50, where the row term sets s_1 and
       sqrt(alpha) W reaches 2^126. Both end with status 0, n = 2 and mu > 0. The conditions of
       the range (W_k below 2^125, every diagonal entry of R'_k below 2^127, no pivot replaced,
       and p W_k below 2^127 for the last pivot p of the scaled R'_k) are asserted on the model's
       run in every iteration.
     - ``test_range_user.test_lone_form_weight_1024``,
       ``test_range_user.test_lone_form_weight_2_20_beside_two_streams``,
       ``test_range_user.test_lone_form_weight_2_80_row_term``
     - not measured
   * - a weight of 2^-126 (M = 4, K = 1, N = d = 1, sigma^2 = 2^-40, P = 1, a warm start, I = 1,
       R = 3, h = 2^56 (1, 1, 0, 0) and V_1 = 2^-140 (32767, -32766, 0, 0), so HV = 2^-84). T lies
       at 2^-107, G = 2^-51 (1, 1, 0, 0), B = 2^-101 and D = 2^-63 in the model, and the job ends
       with status 0, mu = 0 and V_2 = 2^-13 (1, 1, 0, 0).
     - ``test_range_user.test_small_weight_t_in_range``
     - not measured
   * - the single-stream form's D with sqrt(alpha) W above 2^128 (M = 4, K = 1, N = d = 1,
       sigma^2 = 1, h = (1, 1, 1, 1), a warm start with V_1 = a (1, 1, 1, 0), I = 1, R = 3):
       alpha = 2^66, P = 2^96 and a = 2^46, and alpha = 256, P = 2^124 and 3a = 2^62.25. Both end
       with status 0, mu = 0 and V_2 = W / (12 a) (1, 1, 1, 1), 3 2^44 (1, 1, 1, 1) in the first.
     - ``test_range_user.test_lone_form_d_large_weight``
     - not measured
   * - the single-stream form with the largest weight on the last user (M = 4, K = 2, N = (1, 4),
       d = (1, 1), P = 2, a warm V = [e_0 e_1], I = 1, R = 3). User 1 has alpha = 2^127 and
       sigma^2 = 2^-126, and receives user 0's layer at 2^-63 on its row 0 and at 8 on its row 3
       beside its own layer at 1 on row 3, so the third term sets s_1 = -13 and T_1 lies near
       (-2^123.5, 0, 0, 2^58.5). The job ends with status 0 and the constraint active.
     - ``test_range_user.test_lone_form_cross_term_largest_weight``
     - not measured
   * - a single-stream user of one row whose sigma_k^2 W_k lies above the largest wide value while
       every entry of R'_k stays below 2^127 (rows at 2^65, sigma^2 near 2^123), mu = 0 and V_3
       emitted
     - ``test_range_user.test_lone_user_noise_times_weight_above_range`` (two seeds)
     - not measured
   * - a single-stream user of four rows whose row 3 of HV lies above 2^64 at V_1 (rows at 2^64
       and 2^61), mu = 0 and V_3 emitted
     - ``test_range_user.test_four_row_user_square_above_range`` (two seeds)
     - not measured
   * - R'_k above the largest wide value (near 2^135 to 2^137) for two users of two streams, with
       the constraint active
     - ``test_range_user.test_interference_above_range`` (three seeds)
     - not measured
   * - a matched filter of rows at 2^62 (row exponents of 62) with P = 1 and the noise raised by
       2^124, so that the scaled noise power is near one. Gaussian rows, each the exact 2^62 image
       of a row peaking in [1/2, 1), with an SNR drawn from 5 to 30 dB, and rows of uniform part
       magnitudes from 0.85 to 1 of 2^62 at 5 dB. In the model's runs every entry of R'_k and
       sigma_k^2 W_k stays below 2^127 (up to 2^124.6 for the Gaussian rows and 2^126.9 for the
       uniform ones). The bound for such a start is ||h||^2, below 12 times 2^124 for rows at 2^62,
       and Gaussian rows stay well under it.
     - ``test_range_user.test_high_channel_seeds`` (seeds 0 to 5 of each channel)
     - not measured
   * - a user whose noise power and rows lie at the top of the wide range (R'_k above the largest
       wide value) or at its bottom, held to float64. The row term sets s_k at both ends and no
       part flushes when scaled.
     - ``test_user.test_noise_range_ends``
     - not measured
   * - the lone single-stream user of the last pair with p_3 W_k above the largest wide value
     - ``test_user.test_lone_user_num_range``
     - not measured
   * - D read by the solver multiplied by exactly 2^c of ``pwr_d_shift``, taken in the request
       cycle, for c from -512 to 511 (among them -64, 200 and 320), with a part flushed to +0
       below the range and saturated above it, against float64 and the format's rules
     - ``test_user.test_d_shift``
     - not measured
   * - D read at every c that takes a part of D 2^c to the lowest or highest exponent of the wide
       range or one step past it, and at both ends of the 10-bit port, for weights near 2^101 and
       1.5 2^127 (W near 2^40 and 1) and near 2^-126 (W near 2^110 and 4). The factor
       2^(a_k + c) lies outside the wide range for some of these c while the part is inside.
       Each part is the read at c = -a_k times 2^(c + a_k) by the format's rules, and that read
       is held to float64.
     - ``test_user.test_d_shift_weight_edges``
     - not measured
   * - a first or a later pivot of the scaled R'_k that saturates, ``NUMERIC``: sigma^2 = 2^-60
       and a part at 2^100, so that R'_k itself lies near 2^201, above the wide range, and the last
       term caps s_k at 33. The other user is held to float64.
     - ``test_user.test_numeric_saturated_pivot``
     - not measured
   * - a part at 2^75 on the first or the second row of R'_k against a noise power of 2^10 or
       2^-10, where the noise term alone would saturate that pivot of the scaled R'_k. The third
       term sets s_k, ``NUMERIC`` is clear and both users are held to float64.
     - ``test_user.test_pivot_in_range_by_row_scale``
     - not measured
   * - a weak row beside the third term: the same job with a noise power of 1 or 1/2 and the part
       on the second row, so the first row receives a quarter of the noise power (a square of
       2^-102 or 2^-100 when scaled) beside a square 2^151 above it. ``NUMERIC`` is clear and both
       users are held to float64.
     - ``test_user.test_weak_row_beside_last_term``
     - not measured
   * - a product of scaled parts that flushes while the third term sets s_k: the same job with the
       part at 2^75 on either row and the other row's interfering part at 0.75 2^(s_k - 63), whose
       square is 0.5625 2^-126 when scaled, below 2^-26 of the scaled noise power (2^-100 or
       2^-99). ``NUMERIC`` is clear and both users are held to float64.
     - ``test_user.test_flushed_square_beside_last_term``
     - not measured
   * - the lone single-stream user at an SNR and an INR of 2^64 (K = 2, N = (1, 4), d = (1, 1),
       sigma^2 = 2, the own layer on rows 0 to 2 and the other layer on row 3), whose
       NUM = p_3 W_k lies above the largest wide value unscaled and inside it at s_k.
       ``NUMERIC`` is clear and the rates, T and D of both users are held to float64.
     - ``test_user.test_lone_user_snr_inr_2_64_held``
     - not measured
   * - the lone single-stream user's NUM = p_3 W_k above the largest wide value at s_k, with W_k
       near 2^100 and R'_k inside the range (the same shape, sigma^2 = 2^-60, the own layer at an
       SNR of 2^98 and the other layer at an INR of 2^160, so W_k p_3 lies above 2^224 sigma^2 and
       the third term sets s_k to 20).
       ``NUMERIC`` is set and T_k is zero, with the rates, D and the other user's T held to
       float64.
     - ``test_user.test_lone_user_num_saturates``
     - not measured
   * - the lone single-stream form with alpha_k from 2^-20 to 2^27 and W_k from 2^60 up to
       2^125 (1 - 2^-10), with sqrt(alpha_k) W_k below 2^127, for users of one and four rows run
       alone, second of two and last of five, on each core and bank where that form runs, with
       the other layers at 2^2 to 2^10 times the noise and sigma^2 from 2^-110 to 2^40. Among
       the cases is one user of one row with alpha = 1024, sigma^2 = 1 and HV = 2^60, so
       W = 1 + 2^120 and T = 32. The conditions of the range are asserted on each case, both the
       row and the third term set s_k, ``NUMERIC`` is clear and the rates, T and D of every user
       are held to float64.
     - ``test_user.test_lone_user_large_weight``
     - not measured
   * - the lone single-stream form with alpha_k from 2^40 to 2^100, where the row term sets
       s_k, and sqrt(alpha_k) W_k up to 2^126 (W_k from 2^60 to 2^86), for users of one and
       four rows in the same placements. ``NUMERIC`` is clear and every user is held to
       float64.
     - ``test_user.test_lone_user_heavy_weight``
     - not measured
   * - single-row users whose noise power lies 2^129 below the interference that each receives:
       the matched-filter start of H rows 16 (1, 0, 0, 0) and 16 (1, 1, 0, 0) at P = 1 with
       sigma^2 = 0x022aaaab, and six drawn jobs of two and three users with rows at 2^20 to 2^60.
       ``NUMERIC`` is clear and the rates, T and D are held to float64.
     - ``test_user.test_interference_2_129_above_noise``
     - not measured
   * - single-row users whose noise power lies 2^235 below the interference that each receives,
       with R'_k below 2^126 and sigma_k^2 above 2^-125: the matched-filter start of H rows
       2^60 (1, 0, 0, 0) and 2^60 (1, 1, 0, 0) at P = 1 with sigma^2 = 0x052aaaab, and six drawn
       jobs of two and three users with 10 to 20 dB between their gains. The fourth term sets
       every s_k. ``NUMERIC`` is clear, no part read is saturated, and the rates, T and D are held
       to float64.
     - ``test_user.test_interference_2_235_above_noise``
     - not measured
   * - alpha = 2^-126 with sigma^2 = 2^-40 and HV = 2^-84, so that T = 2^-107 and D = 2^-63 are
       read at the ports within the tolerance of float64, with ``NUMERIC`` clear
     - ``test_user.test_tiny_weight_t_in_range``
     - not measured
   * - the lone single-stream user with sqrt(alpha_k) W_k above the wide range: alpha = 2^66 with
       HV = 3 2^46, and alpha = 256 with W = 1 + 2^124.5. D is held to float64 at c = 0 and at the
       c of the job's budget (-48 and -62), T and the rates too, with ``NUMERIC`` clear and no
       part read saturated.
     - ``test_user.test_lone_user_d_weight_split``
     - not measured
   * - a lone user of four rows with alpha = 2^127 and sigma^2 = 2^-126, the other user's layer on
       its rows 0 and 3 at 2^-63 and 8 and its own layer at 1 on row 3, so that s_k = -13 and T_k
       lies near (-2^123.5, 0, 0, 2^58.5). ``NUMERIC`` is clear, no part read is saturated, and
       both users are held to float64.
     - ``test_user.test_lone_user_weight_2_127``
     - not measured
   * - the lone single-stream user of four rows whose last pivot of the scaled R'_k lies near
       2^126.6, so its reciprocal flushes: sigma^2 = 2^-126, alpha = 1, rows 0 to 2 zero, and row 3
       holding the own layer at 2^61 and the other user's layer at 2^63.3. The last term sets
       s_k = 0, and W = 1.0412, r = 0.0583 and D = 1.0204, nearly all of W - 1 coming from the
       last entry of Z_k. Two drawn cases place the own layer at 2^60 to 2^62 and the other at
       2^62.5 to 2^63 and at 2^63 to 2^63.4. The conditions of the range are asserted on the
       model's run of each case, ``NUMERIC`` is clear, no part read is saturated, and both users
       are held to float64.
     - ``test_user.test_lone_user_last_pivot_above_2_126``
     - not measured
   * - the group form for a user of two rows and two streams in a group of two, ahead of the last
       two users, with sigma^2 = 1, alpha = 1 and its own layers at (2^62, 2^62) and (0, 2^63), so
       W22 = 1 + 5 2^124, r = 250.00, D00 = sqrt(0.8) 2^62 and T row 0 near (0.894, -0.447). W_k
       lies above the range of the interface specification, so the case checks the order of the
       group form's operations only. ``NUMERIC`` is clear, no part read is saturated, and every
       user is held to float64.
     - ``test_user.test_group_two_streams_w22_above_2_125``
     - not measured
   * - the lone single-stream user of one row with alpha = 3 2^-126, sigma^2 = 1 and HV = 2^63.8,
       so W = 1 + 2^127.6 and D = 3.0157. W_k lies above the range of the interface specification,
       so the case checks the order in which the weight and W_k enter D_k only. ``NUMERIC`` is
       clear, no part read is saturated, and T, D and the rate are held to float64.
     - ``test_user.test_lone_user_tiny_weight_w_2_127``
     - not measured
   * - a user of two rows whose first row receives 2^129 times its noise power and whose second
       receives exactly zero, so the second pivot of R'_k is sigma_k^2, with the interfering part
       at 2^4, 2^40 and 2^90. ``NUMERIC`` is clear and both users are held to float64.
     - ``test_user.test_zero_interference_row_beside_2_129``
     - not measured
   * - the third term setting s_k: sigma^2 = 2^-60 for four users of two rows at 2^20 and 2^-20
       in each combination. Three users take s_k = 20 from the third term, with a scaled noise
       power of 2^-100, and one takes s_k from its rows.
       ``NUMERIC`` is clear and every user is held to float64.
     - ``test_user.test_last_term_sets_shift``
     - not measured
   * - the lanes at or above L holding saturated, very large, very small and flushed parts. The
       results equal those of the same job with zeros there, bit for bit, and are held to float64.
       Two users have parts that would flush at the shift that a saturated part gives.
     - ``test_user.test_spare_lanes_ignored``
     - not measured
   * - rows of zeros with random signs and fractions beside one small nonzero part in an own
       layer, from which h_k is taken: the row term sets s_k (sigma^2 = 2^-100, part near 2^-40),
       or the noise term does and the part would flush at the shift of a saturated part
       (sigma^2 = 1, part near 2^-100). Every user is held to float64.
     - ``test_user.test_flushed_parts_beside_small_part``
     - not measured
   * - noise powers near 1e38 for every user of a mixed job, with rows near 2^56 (noise term) and
       2^64 (row term, R'_k above the largest wide value), held to float64
     - ``test_user.test_high_noise_held``
     - not measured
   * - first pivot of C_k for d_k = 2 without cancellation
     - ``test_user.test_aligned_rows``
     - not measured
   * - guard before convergence, falls just inside and outside 2^-10
     - ``test_user.test_guard_and_convergence``, ``test_ctl.test_stop_rules``,
       ``test_closure.test_start_v_by_guard`` (a 6% fall at iteration 2, with a zero threshold and
       with 2^-7, where convergence is also due)
     - ``guard_fired``, ``top_nonmonotone``, ``top_start_v_job``
   * - convergence test with a nonzero threshold
     - ``test_cover_top.test_converged_job``, ``test_top.test_corner_jobs``,
       ``test_ctl.test_stop_rules``
     - ``convergence_fired``, ``top_converged``, ``top_converged_job``
   * - a channel that flushes whole on load (row exponents of -128): every rate exactly zero, the
       guard passes and the convergence test stops the job at iteration 2 with an all-zero V_2. A
       single-stream user of 1 to 4 rows sits before or after a user of two streams, with
       sigma^2 of 0.013, 0.2 and 3, and the record is compared word for word.
     - ``test_range.test_flushed_channel_zero_rate``
     - not measured
   * - emitted start V with mu reported as zero, ``START_V``, after the guard and after a failed
       search in iteration 1
     - ``test_ctl.test_stop_rules``, ``test_closure.test_start_v_by_guard``,
       ``test_closure.test_search_fail``, ``test_range.test_two_pass_start_emitted_by_search_fail``
     - ``guard_fired``, ``top_start_v``, ``top_start_v_job``
   * - probe 0 feasible within P, mu = 0
     - ``test_pwr.test_inactive``, ``test_top.test_corner_jobs``
     - ``search_mu_zero``
   * - bracket from the tangent bound, R = 1, 6 and 10 rounds
     - ``test_pwr.test_active``
     - ``search_hi_tangent``
   * - probe 0 fails a pivot: lower bound from the smallest diagonal, raised upper bound,
       ``MU0_INFEASIBLE``
     - ``test_pwr.test_identical_channels``, ``test_top.test_corner_jobs`` (two users with
       identical channels), ``test_chol.test_pivot_fail``
     - ``search_hi_raised``, ``mu0_infeasible_flag``, ``top_mu0_infeasible``
   * - lower bound clamped to the upper bound
     - ``test_pwr.test_clamp_lower_bound``
     - ``search_lo_clamped``
   * - tangent lower bound below the wide range, which leaves the search as zero, so the rounds
       quarter [0, mu_hi]
     - ``test_pwr.test_lower_bound_flushes``
     - not measured
   * - norm above the largest finite wide value at mu = 0, lower bound 2^-24 tr(B), with and
       without ``chol_infeasible``
     - ``test_pwr.test_saturated_norm``, ``test_chol.test_saturation``
     - not measured
   * - sums of squares and bounds beyond the wide range: ||X_0||_F^2 near 2^-160 and 2^-232 with
       the tangent lower bound, and P = 2^127, searched as P' = 2 on norms scaled by 2^-126
     - ``test_pwr.test_scaled_channel``, ``test_pwr.test_budget_at_top``
     - not measured
   * - search against P' = P 2^2c on norms scaled by 2^2c (P = 2^-120, 2.75 2^-120 and
       1.5 2^100), bit for bit the search of the same problem at P' with unscaled norms
     - ``test_pwr.test_budget_scaled``
     - not measured
   * - the check after a search: 2^-c exactly for mu = 0 and p <= P', sqrt(P / p) above it and
       when mu > 0, no pass for a factor of one, and no 2^-c at a start check or after
       SEARCH_FAIL or a reset
     - ``test_pwr.test_scale_after_inactive_search``, ``test_pwr.test_scale_after_active_search``,
       ``test_pwr.test_scale_start_checks``
     - not measured
   * - a second run of probe 0 at c_0 when 0 < p(0) < 2^-64 P' (p(0) = 2^-100 P' with P near
       2^-20 and 2^40, p(0) near 2^-300 with P = 2^-126, and p(0) one step below 2^-64 P'), mu = 0
       with that run's slot, and the check after it with 2^-c_0 up to P 2^2c_0 (two passes for
       c_0 = 150) and sqrt(P / p) above it
     - ``test_pwr.test_probe0_repeat``
     - not measured
   * - an infeasible second run of probe 0 fails the search with mu = 0 and that run's slot and
       leaves ``MU0_INFEASIBLE`` clear, and the check after it is a start check without 2^-c_0.
       The run fails by ||X||_F^2 near 2^134 at c_0, found by the search alone and with
       ``chol_infeasible``, and by a saturated element that only the solver flags.
     - ``test_pwr.test_probe0_repeat_infeasible``
     - not measured
   * - p(0) = 2^-64 P', one step above it, and p(0) = 0 run probe 0 once, and the check after
       the search applies 2^-c
     - ``test_pwr.test_probe0_no_repeat``
     - not measured
   * - ``pwr_d_shift`` is c from the first cycle of a search to its end (c = 60, 0, -50 and -30,
       mu = 0 and mu > 0), also in the search after one that ran probe 0 twice, and holds while
       any probe runs
     - ``test_pwr.test_d_shift_from_start``
     - not measured
   * - searches with mu > 0 (p(0) from 1.1 P to 2^10 P) and one with probe 0 infeasible run
       probe 0 once at c and match the model, and the forced check after them uses the true P
     - ``test_pwr.test_active_search_unchanged``
     - not measured
   * - scale factor from a power of V beyond the wide range, and factors below 2^-126 or at and
       above 2^128 applied in two passes
     - ``test_pwr.test_scale_extended``, ``test_ctl.test_split_scale``
     - not measured
   * - ||Y||_F^2 above 2^16 P makes a probe infeasible
     - ``test_pwr.test_y_above_budget``
     - not measured
   * - ||X_0||_F^2 far below the wide range (near 2^-160, with H raised by 2^40 and P lowered by
       2^80), the tangent bound and every probe of the bracket held at the extended range
     - ``test_range.test_search_norm_below_range`` (three seeds, 5 to 20 dB)
     - not measured
   * - ||X||_F^2 above the largest wide value at every probe (near 2^156), with the scale factor
       inside the wide range (channel at 2^-40, P = 2^80). The solver holds it times 2^-80, so
       the job completes with n = 2 and mu > 0, and HV, R'_k and X as held stay inside the wide
       range.
     - ``test_range.test_norm_above_range_in_scaled_range`` (with the two-pass job above, both
       builds)
     - not measured
   * - X of the solver near 2^-120, where its smaller parts flush unless D is scaled by 2^c: an
       ordinary job of two users (one and two streams, alpha 1.289 and 3.193, sigma^2 1.727e-5
       and 0.347, t = 2^-5, I = 2, R = 3, matched-filter start) with its channel 2^62 higher
       (row exponents 57, 57, 62, 61) and P = 2.197e-37, and with its channel 2^60 higher and
       P = 8.6e-37. Each run also logs the float64 rate of the emitted V beside the model's.
     - ``test_range_solver.test_solver_x_near_bottom_s62``,
       ``test_range_solver.test_solver_x_near_bottom_s60`` (both builds)
     - not measured
   * - one job of three mixed users at 5.6 dB with the constraint active, run with its channel
       scaled by 2^s and P by 2^-2s for s = 0, 30, 60, 62 and -60. Every run is checked against
       the model, and the block's rates and mu 2^-2s of each scaled run against its own run at
       s = 0, within the tolerances of WSR and mu. The job keeps B + mu_hi I below 2^127 at
       s = 62 and its Gram products large enough at s = -60.
     - ``test_range_solver.test_scaled_job_keeps_its_outcome`` (both builds)
     - not measured
   * - inactive constraint (mu = 0 at every iteration, emitted power near 0.56 P) at P = 2^100
       and P = 2^-100 with the channel scaled by 2^-50 and 2^50, where the V that leaves the array
       is scaled back by 2^-c. ||X_0||_F^2 is near 2^191 at P = 2^100. The power of the emitted V
       must lie within (1 +- 0.05)^2 of the model's and its float64 rate within 1% of the model's.
     - ``test_range_solver.test_inactive_constraint_far_budget`` (both builds)
     - not measured
   * - a search that ends at mu = 0 far below the budget: M = 4, single-antenna users of one
       stream, alpha = 1, sigma^2 = 2^-60, channel parts near 2^29 (seeded), a warm start of
       power 2^-100 along the conjugate rows, P = 2^40, R = 3, t = 0, with I = 1 and I = 2. The
       model must end every search at mu = 0 with p(0) near 2^-100, B_ll near 2^119, X near
       2^-110 (below 2^-126 at c = -20 in every part) and a feasible second run at c_0 = 50 or
       51, and ||V_2 - V_1|| must stay within 2^-12 ||V_1||. The jobs are run with one user and
       with two users whose rows are made orthogonal before rounding, and are checked against the
       model with NUMERIC, MU0_INFEASIBLE and SEARCH_FAIL exact. The guard is open at I = 2,
       because WSR_2 lies within 1% of WSR_1, while the model's WSR_2 is within 2^-16 of WSR_1, so
       the status word is also compared with the model's own run.
     - ``test_range_solver.test_second_run_lone_user``,
       ``test_range_solver.test_second_run_two_users`` (both builds)
     - not measured
   * - final probe skipped when the bracket has moved
     - ``test_pwr.test_active``
     - ``search_final_skipped``
   * - no feasible probe, ``SEARCH_FAIL``, the V that entered the iteration is emitted with the mu
       that produced it, and the next job runs undisturbed. At top level the weights are raised
       until the largest diagonal of B, computed from the stored G, lies above the largest wide
       value in the iteration that must fail and below it before, so every probe of that search
       is infeasible. The three cases fail in iteration 1 (B at 1.54 of the largest wide value,
       start V emitted), in iteration 3 of 4 of a single user with mu = 0 (B at 0.96 and then
       1.04, the largest rise this job allows) and in iteration 2 of 4 after a search that ended
       at mu > 0 (B at 0.75 and then 1.36).
     - ``test_pwr.test_search_fail``, ``test_closure.test_search_fail`` (iteration 1),
       ``test_closure.test_later_search_fail`` (iteration 3 of 4),
       ``test_closure.test_search_fail_after_pushed_search`` (iteration 2 of 4)
     - ``search_fail_flag``, ``top_search_fail``, ``top_search_fail_job``
   * - the jobs of those three cases, whose ||X||_F^2 lies above the largest wide value at every
       probe (from 2^144 to 2^152, 2^128.2 to 2^128.4 in iterations 3 and 4, and 2^131 to 2^150)
       and is held times 2^2c far below it. They complete with n = 3, n = 4 with mu = 0, and
       n = 4 with mu near 1.6e-19, and ``SEARCH_FAIL`` is compared exactly.
     - ``test_closure.test_search_fail_job_in_scaled_range``,
       ``test_closure.test_later_search_fail_job_in_scaled_range``,
       ``test_closure.test_pushed_search_job_in_scaled_range`` (both builds)
     - not measured
   * - A near both ends of the wide range (2^-70 and 2^70 scale, diagonals near 2^126), where
       the products conj(a_ki) a_kj leave the wide range, and the infeasibility rule when such a
       product overflows but pivots pass and norms are finite
     - ``test_chol_review.test_range_tiny_identical``,
       ``test_chol_review.test_range_tiny_correlated``, ``test_chol_review.test_range_large_b``,
       ``test_chol_review.test_range_top_diagonal``, ``test_chol_review.test_infeasible_rule``
     - not measured
   * - solver norms and tr(B) outside the wide range: X near 2^-80, ||Y||_F^2, ||X||_F^2 and
       ||D||_F^2 near 2^150 (infeasible), a norm near 2^113 (feasible), tr(B) near 2^130, each
       ||X||_F^2 also against the exact sum of squares of the X read back
     - ``test_chol.test_norm_range``, ``test_chol.test_saturation``
     - not measured
   * - power of V with parts near 2^66 and near 2^-70, written by SCALE, MF and VX
     - ``test_mac.test_power_range``
     - not measured
   * - singular B
     - ``test_chol.test_pivot_fail``, ``test_closure.test_numeric_pivot`` (a user whose own
       layer does not reach it)
     - not measured
   * - absent layers (a zero diagonal of B), alone, beside nonzero entries of their row, beside a
       failing pivot, and every layer absent
     - ``test_chol.test_absent_layers`` (mu = 0 and mu > 0 against the model),
       ``test_chol.test_absent_beside_failing_pivot``, ``test_closure.test_zero_channel_user``
       (a user with an all-zero channel row, absent in every search),
       ``test_closure.test_switched_off_user`` (a user 60 dB below two others, absent from
       iteration 3, where probe 0 turns feasible)
     - not measured
   * - a saturated value that never reaches X or a norm (a saturated U entry times a zero z)
       makes the probe infeasible, in every slot, and the next probe of the slot starts clean
     - ``test_chol.test_saturated_factor``
     - not measured
   * - jobs back to back with the next job fetched ahead
     - ``test_top.test_back_to_back``
     - ``top_ok``

In exact arithmetic the probe at the initial mu_hi always passes. When probe 0 is feasible, p,
||Y||_F^2, ||X||_F^2 and the ratio of each pivot to its diagonal all move the safe way as mu
grows. When it is not, mu_hi >= ||D||_F^2 / (4P) keeps ||Y||_F^2 at or below 4P, and
mu_hi >= 2^-13 of the largest diagonal of B keeps every pivot above its limit. The solver holds
the norms times 2^2c, where P 2^2c = P' lies in [1, 4). At mu_hi the held ||Y||_F^2 is then at
most 4P', and the held ||X||_F^2 at most P' / lambda_min, with lambda_min the smallest
eigenvalue of B over the present layers. The bound is approached only when D lies along the
eigenvector of lambda_min and ||D||_F^2 is near 4P lambda_min. A present layer has a diagonal of
B of at least 2^-126, so a job of one present layer cannot saturate at mu_hi. ``SEARCH_FAIL``
by saturation therefore needs lambda_min below P' 2^-128 while every present diagonal stays at
or above 2^-126, or mu_hi flushing to zero. A diagonal of B above the largest wide value makes
every probe fail its pivot test instead, which gives the same outcome and status bits without a
saturated norm.

A search of a job whose B lies inside the wide range therefore fails by a saturated norm only in
rare jobs whose one present diagonal of B lies near 2^-126, where the absent-layer decision is
open. In a random search over 3,400 jobs of two users with nearly parallel rows, no job with every
layer present and no open decision saturated more than 46% of its probes. ``test_search_fail``,
``test_later_search_fail``, ``test_search_fail_after_pushed_search`` and
``test_range.test_two_pass_start_emitted_by_search_fail`` reach ``SEARCH_FAIL`` through a
saturated diagonal of B instead. Jobs whose unscaled norms leave the wide range run as ordinary
jobs in the three tests of ``test_closure`` whose names end in ``_in_scaled_range`` and in
``test_range.test_norm_above_range_in_scaled_range``.

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - feature or corner case
     - test
     - cover point
   * - latency of 32,000 cycles for the stated large-build job
     - ``test_review.test_latency_full_size`` (large build only), counted from the first AR of
       the descriptor read, which the DMA issues a few cycles after the sequencer takes the entry,
       to the last B. A second figure is counted from the earlier of the AW and W handshakes of
       the ``PUSH`` write that queued the job, which comes before the take, to the last B. It
       bounds the latency from above and is held to the same 32,000 cycles.
     - not measured here
   * - cycles of that job by phase and iteration, taken from the states of the sequencer and of
       ``ust_pwr``, with a phase for every cycle from the descriptor AR to the last B
     - ``test_review.test_latency_full_size`` (logged)
     - not measured here
   * - ``ust_user`` finishes one user of 4 rows and 16 layers every 64 cycles, and its last two
       users at most 250 cycles after the last HV rows at M = 64
     - ``test_user.test_pace``
     - not measured
   * - cycles of one solver probe
     - ``test_chol.test_cycles``
     - not measured
   * - HV array utilization of at least 75% at each build's full size, counted from the op's
       first read to its last write
     - ``test_mac.test_hv_full_size``
     - not measured
   * - HV utilization of at least 75% in a whole job of K_max users of 4 rows and one stream,
       at M = 32 and at M_max, in each of two iterations. It is the N L M complex products of
       HV over the lane count times the cycles of the HV phase, which is counted from the
       sequencer's state as in the latency breakdown and excludes the user tail. The tail is
       logged.
     - ``test_review.test_hv_utilization`` (``make test-review-util`` and
       ``make test-review-util-small``)
     - not measured

Accuracy campaign
-----------------

``make accuracy`` runs 200 seeded jobs on the large build, outside CI. Each emitted V is rated in
float64 by the sum-rate of the MMSE receivers and set against the float64 run of the interface
specification's algorithm (``dv/model/wmmse_float.py``) from the same start V and with the same
rounds. A job counts when its sum-rate is within 2% of the reference, and the requirement is 95%
of the 200.

The reference is the algorithm of the interface specification with every quantity held in
float64 and none of the block's formats: the same start, the same update through W_k, C_k, T_k,
G, B and D, the same multiplier search (probe 0 alone at mu = 0, its infeasibility rules, the
bounds and their fallbacks, the quarter points, the final probe) and the scale pass. Three rules
are carried over with these changes:

- Saturation becomes float64 overflow. A probe is infeasible when ||Y||_F^2, ||X||_F^2 or p is
  not finite.
- The quarter points are placed in the wide bit pattern of the two ends of the bracket, as in
  the block, and each probe runs at the value of its pattern. The ends are rounded to the wide
  format only to place the points. While the upper end is still the initial bound, the final
  probe and the answer use that bound in float64.
- A layer is absent from a search when its diagonal of B is below 2^-126, the value below which
  the wide format flushes it to zero. Its row and column of A are those of the identity and its
  row of D is zero in every probe of that search, and the bounds are formed from that system.

The reference runs for the iterations that produced the emitted V. That count is read from the
record: it is n when the iteration limit ended the job, and n - 1 when NONMONOTONE, CONVERGED or
SEARCH_FAIL is set. The reference applies no stopping rule of its own during the campaign. For
each job it is also run with the guard and the convergence test to the descriptor's limit, and
the summary lists the jobs in which that run would stop at another count. It does not change the
figure.

Every miss is printed as a list, together with the worst deviation and the power range over the
jobs that ended with mu > 0. Each miss carries the iteration count, the block's and the
reference's mu, and its status word decoded into the stopping rule (NONMONOTONE, CONVERGED,
SEARCH_FAIL or the iteration limit) and the flags MU0_INFEASIBLE, NUMERIC and START_V. The misses
are counted by stopping rule, by round count and by MU0_INFEASIBLE. The power bound and the
0.97 P floor are checked on every job, and a job that breaks either fails the run.

The textbook form of the update, V = (sum_k alpha_k H_k^H U_k W_k U_k^H H_k + mu I)^-1 times the
stacked alpha_k H_k^H U_k W_k, is kept in ``dv/model/wmmse_ref.py`` as an independent check of
the push-through form. ``test_float_run.test_textbook_equals_push_through`` solves every feasible
probe of four iterations of six seeded jobs both ways and requires the two V to agree to 10^-8 of
their norm. The jobs include weak users 40 dB down, L = M with one and two streams a user, and
identical channels, whose probe 0 fails its pivot test.

The search rules of the reference are pinned by the model tests in ``dv/model/test_float_run.py``,
run by ``make model-test``. Each expected value is derived by hand or computed independently of
the search, for example from the closed form of p(mu) for a diagonal B. The clamp of mu_lo to
at most mu_hi has no test, because the tangent and fallback lower bounds lie below the upper
bound in exact arithmetic and only rounding could reach it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - rule
   * - ``test_probe_zero_fails_norm_rule``
     - probe 0 infeasible by ||Y||_F^2 > 2^16 P, the fallback bounds 2^-24 tr(B) and
       ||D||_F^2 / (4P), and every probe of three rounds at hand-placed quarter points
   * - ``test_probe_zero_fails_pivot``, ``test_probe_zero_pivot_bound_at_or_below_floor``
     - the relative pivot test at exactly 2^-14 of the diagonal, and the fallback lower bound from
       the smallest diagonal up to the failing row
   * - ``test_tangent_lower_bound``, ``test_upper_bound_from_trace_when_smaller``
     - a feasible probe 0, the tangent bound, both terms of the upper bound, and the final mu
       against the root of the closed form
   * - ``test_final_probe_at_the_initial_upper_bound``, ``test_final_probe_keeps_the_float64_bound``
     - the final probe when no round moves the upper end, and its mu in float64
   * - ``test_budget_met_at_mu_zero``
     - a feasible probe 0 within the budget ends the search
   * - ``test_absent_layer_threshold``, ``test_every_layer_absent``,
       ``test_absent_layer_does_not_steer_the_search``, ``test_zero_channel_user``
     - the absent-layer rule on both sides of 2^-126, with every layer absent, against the same
       system without the layer, and in a job with a zero-channel user against the same job
       without that user
   * - ``test_stopped_by_the_guard``, ``test_guard_before_convergence``,
       ``test_stopped_by_convergence``
     - the guard before the convergence test, with every sum-rate recomputed from the MMSE
       covariance, and the campaign's fixed count reaching the same V as the guard
   * - ``test_iterations_from_the_record``
     - the count read from the record against the model's emitted V
   * - ``test_scale_pass_holds_power``
     - the scale pass when mu > 0 and when mu = 0

Configurations are drawn by ``dv/accuracy/accuracy_cases.py`` from one fixed master seed
(0x55a7c3) and the job's index, so the set is the same on every run. The master seed was set
once, before the first run over the full iteration range, and is not changed after results are
seen.

.. list-table::
   :header-rows: 1

   * - parameter
     - drawn from
   * - M
     - 4 to 64 (job 0 has M = 4 and one layer, job 1 has M = 64 and 16 layers)
   * - layers L
     - 1 to min(16, M)
   * - users
     - N_k from 1 to 4 and d_k from 1 to min(2, N_k), added until their streams reach L
   * - SNR
     - -5 to 30 dB, the same for every user
   * - user gains
     - spread evenly over 40 dB when K > 1
   * - P
     - 0.25, 1, 4 or 64
   * - start
     - warm start for about one job in five, matched filter otherwise
   * - iterations I
     - 1 to 8, the whole range of the descriptor
   * - rounds R
     - 1 to 10, the whole range of the descriptor

The jobs run in shards of the same set (``ACCURACY_SHARDS``, 4 by default), each in its own
simulation. Each shard also compares its jobs with the reference model under the tolerances of
the interface specification and lists the differences, which do not count against the figure.

On commit 0770b29 the campaign ran to its end in 8,367 s with four shards: 200 of 200 jobs within
2%, worst deviation -0.08% (seed 98), no miss, and no job differing from the reference model.
Twelve of its seeds (184 to 198 of shards 0 to 2) were also run on their own with
``ACCURACY_SHARDS=200`` while the campaign was running, and gave the same sum-rates and status
words.

Design review cases
-------------------

Each case of the review of the plan is listed with the tests that run it. The cases of the later
reviews (solver, DMA streams and solver retiming) name their tests in the design review itself.
The full-size jobs of ``test_review`` run on the large build in the simulator only, so they add
nothing to the coverage figures.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - case
     - test
     - state
   * - 1
     - ``test_review.test_case1_unit_budget``, ``test_pwr.test_y_above_budget``
     - top-level job and unit rule. The test first asserts that some probe of the model's run is
       infeasible by the ||Y||_F^2 rule.
   * - 2
     - ``test_review.test_case2_large_budget``, ``test_pwr.test_saturated_norm``
     - top-level job and unit rule. The test first asserts that the mu = 0 probe of some iteration
       of the model's run is infeasible by saturation.
   * - 3
     - ``test_review.test_case3_mixed``, ``test_top.test_mixed_jobs``, the power and WSR invariants
       on every job
     - top-level job
   * - 4
     - ``test_top.test_corner_jobs`` (identical channels), ``test_chol.test_pivot_fail``
     - top-level job and unit rule
   * - 5
     - ``test_chol.test_slots_and_x_port``, ``test_chol.test_back_to_back``,
       ``test_chol.test_round_cycles``
     - unit tests. The cycles of a round are printed and compared with the plan.
   * - 6
     - ``test_user.test_guard_and_convergence``, ``test_ctl.test_stop_rules``,
       ``test_closure.test_start_v_by_guard``
     - unit rules and a top-level job in which the guard and the convergence test are both due
   * - 7
     - ``test_user.test_pace``, ``test_review.test_latency_full_size``,
       ``test_review.test_hv_utilization``
     - the pace of ``ust_user``, the latency, and the HV utilization of whole jobs at M = 32,
       with the user tail after each HV phase logged beside it
   * - 8
     - ``test_top.test_reset_mid_job``, ``test_system.test_reset_in_traffic`` (reset on an R beat
       and on a W beat that is not the last of its burst), ``test_review.test_reset_during_search``
     - top-level jobs
   * - 9
     - ``test_top.test_refused_pushes``, ``test_top.test_rejects_then_good``,
       ``test_ctl.test_push_refused``, ``test_ctl.test_rejects``
     - top-level jobs and unit rules
   * - 10
     - ``test_dma.test_store_v``, ``test_top.test_uniform_jobs`` (M = 4, L = 1)
     - top-level job and unit sweep
   * - 11
     - none beyond case 3
     - no test needed
   * - 12
     - the accuracy run (``make accuracy``)
     - campaign outside the coverage run
   * - 13
     - ``test_review.test_case13_aligned_users``, ``test_pwr.test_identical_channels``
     - top-level job and unit rule
   * - 14
     - ``test_review.test_case14_identical_single_antenna``, ``test_pwr.test_identical_channels``,
       ``test_pwr.test_search_fail``
     - top-level job and unit rules. Probe 0 fails its pivot test in every iteration with B
       singular up to rounding, so the tolerances hold mu, V and the WSR only to the invariants
       and the stop rules. The checker still compares them with the model, mu through p.
   * - 15
     - ``test_review.test_case15_equal_rows``, ``test_review.test_case15_mu``,
       ``test_user.test_aligned_rows``
     - top-level job and unit rule. ``test_case15_equal_rows`` checks the job without its mu.
       ``test_case15_mu`` checks it with its mu, which follows the rounding of a B that is
       singular up to rounding, so it passes where the block's mu matches a branch of the model.

Release 1.0
-----------

Release 1.0 is the revision whose README states it. ``make ci`` passed through ``.ci/run`` on a
clean clone on commits b8af6af and 8ec7c18, and ``make synth`` and ``make accuracy`` ran to
their end on b8af6af, with the two missed targets listed in the README's known issues.
``make pnr`` passed on commit 58fca9e, whose RTL, constraints, layout scripts and gate-level tests
are those of the release.

Jacobi engine
-------------

The engine ``ust_jev`` is verified at its ports against a reference model written from the
interface specification (section Jacobi engine). The model (``dv/jev/jev_model.py``) runs a job
from its descriptor and R image: validation and reject reasons, the load with its scaling,
conjugation, flush below 2^-126 and NOT_PSD flag, the circle ordering, the threshold test, the
rotation rule with its c = 1 rule, the stopping rule, the norms, the ranking with ties by index,
the beam rule, the fraction, the eigenvector scaling and block-floating conversion, the record
and the status. It runs once in float64 and once with the wide format's rounding at every
product, sum, Gram entry, c and s where the engine rounds. The float64 truth is
``scipy.linalg.eigh`` of the loaded A.

Model tests
~~~~~~~~~~~

``make model-test-jev`` runs in ``make test``. It checks that every step of the ordering is a set
of disjoint pairs and that every pair meets exactly once per sweep for every M from 2 to 64, that
a rotation leaves the pair orthogonal and its energy unchanged in both arithmetics, the sign and
c = 1 rules, the load of scaled, conjugated and flushed elements, every reject reason and its
precedence, no record for a misaligned record address whatever reason is reported, the beam rule
against a bit-exact recount, the column conversion, the model's wide rounding against the
bit-exact arithmetic library, and the model against eigh on random covariances at S = 15. The
checker of the top-level tests is tested on the model's own output and on thirteen faults planted
in it (a wrong tag, reason, e_max, eigenvalue, order, vector, exponent, B_out or fraction, a stray
or missing byte, a status bit and a rotation count), each of which it must report, and on planted
faults of the command order.

Top-level tests
~~~~~~~~~~~~~~~

``make test-jev`` (in ``make test``) drives ``ust_jev`` through the register port with an
AXI4-Lite master and serves its memory port with an AXI RAM model that answers SLVERR on chosen
byte ranges. On every job the testbench checks:

- every descriptor completes exactly once, in push order, with the model's tag, code and reason;
- the bytes written are exactly the job's footprint (the B_out exponent bytes and columns, the M
  eigenvalues, the record), no byte outside any job is written, and bytes whose strobe is off are
  driven as zero;
- every burst is INCR, full width, at most 16 beats, ID 0, ``axcache`` 0011, and never crosses
  4 KB, the five commands come in order with each starting after every response of the one
  before, and no more than 8 bursts are outstanding;
- the record against the model: e_max exactly, the sweeps run and rotations exactly unless the
  model met a pair within its margin of the threshold, exactly one of CONVERGED and NOT_CONVERGED
  and its agreement with the rotation count, the ratio against tau;
- B_out and the fraction bit for bit from the emitted eigenvalues by the beam rule;
- the eigenvalues non-increasing and within 2^-14 lambda_max of the model's;
- every emitted column normalized (largest mantissa from 16384 to 32767) or zero with exponent
  zero, a zero column exactly where the eigenvalue is zero and RANK_DEFICIENT is set;
- every emitted eigenvector inside the span of the model's columns whose eigenvalues lie within
  2^-11 lambda_max of its own, which compares repeated eigenvalues as subspaces;
- the emitted eigenvectors orthonormal (E^H E - I within 2^-11, off the diagonal within
  2^-11 + tau) when the job converged or the model's own columns are orthonormal.

.. list-table::
   :header-rows: 1

   * - test
     - cases
   * - ``test_registers``
     - reset values, SLVERR on unlisted addresses, ignored writes of read-only registers, W
       before, with and after AW, an unaligned read, a misaligned push, partial strobes, a push
       with no strobe and one whose strobe drops the low byte, ``irq`` against ``IRQ_EN``
   * - ``test_small_sizes``
     - M = 2, 3, 4, rank 1, the identity and a diagonal matrix (one sweep, no rotation),
       repeated eigenvalues, the zero matrix
   * - ``test_size_sequence``
     - M = 64 with B_max = M, then M = 63 with B_max = 40, then M = 40, one sweep each (design
       review JR-1)
   * - ``test_numeric_corners``
     - a 60 dB spread, an indefinite R (NOT_PSD), tau = 0 with sweep limits 1 and 8, B_max = M,
       the energy rule choosing 1, B_max and a middle value, rows quantized apart (non-Hermitian A)
   * - ``test_vector_parts``
     - eigenvectors whose largest part is the last element, and largest parts just below and
       just above 1/2, at 1 - 2^-17 and just above 1/4 (design review JR-5)
   * - ``test_rejects_then_good``
     - every reject reason, each followed by a good job
   * - ``test_rejects_misaligned_record``
     - a rejected job for each reason from 1 to 8 (M = 0 and M = 65, B_max = 0, S = 0, f above
       one, tau infinite, and R, eigenvector and eigenvalue addresses off 64-byte alignment), each
       with its record address at 0x...199, and reason 9 alone. Each is followed by a good job,
       and then all of them are queued before a good job. Every completion must carry REJECTED
       with the lowest reason, and no byte may be written for a rejected job. With the sequencer
       of commit 7dd0517 every case of reasons 1 to 8 failed on a two-beat write of 64 bytes at
       0x...180.
   * - ``test_bus_errors``
     - SLVERR on the descriptor, on R, on the exponent beat and on an element beat of the
       eigenvectors, on the eigenvalues and on the record, each followed by a good job
   * - ``test_backpressure``
     - random stalls on all five memory channels and on the register port's B and R, two seeds
   * - ``test_full_queue``
     - 16 pushes, a 17th refused with SLVERR and ``ERROR[0]`` (both bits when it is also
       misaligned), the busy bit of a running job, then all 16 in order
   * - ``test_full_completion_fifo``
     - 17 jobs with no completion taken until the FIFO is full, then all 17 in order
   * - ``test_register_collisions``
     - a write of one to ``IRQ_STATUS[0]``, reads of ``IRQ_STATUS`` and ``COMP_POP``, a push to a
       full queue and a clear of ``ENABLE``, each swept over the cycles around a completion
   * - ``test_irq_collisions``
     - the sweeps of ``test_ctl.test_irq_write_collision`` at the engine's ports, with the same
       checks of ``irq`` in every cycle. The completion's cycle is the one before ``irq`` rises in
       a reference run, and in every run of the sweep it must stand at the same distance from the
       record's B response as in the reference run. As in the unit test no pulse can be seen, and
       the test also passes on the register block of commit 7dd0517.
   * - ``test_reset_mid_sweep``
     - reset in the first sweep of an M = 64 job, ready and valid signals low in reset, a read of
       ``ID`` valid in the first cycle after reset, no write after it, then jobs at M = 40 and 7
   * - ``test_reset_mid_traffic``
     - reset with half of the R beats in, after the first W beat of the eigenvector store and
       during the last bursts of the stores, each with no byte outside the job's three areas
       before it, a read of ``ID`` in the first cycle after it, no write after it and a good job
   * - ``test_mixed_queue``
     - twelve jobs queued at once under backpressure: good jobs, rejects, read errors on the
       descriptor and on R, a write error on the eigenvalues and a misaligned record address
   * - ``test_random_jobs``
     - ten jobs on a fixed seed with M up to 20 and random rank, spread, repeats, sweep limit,
       tau, f and B_max

``make test-jev-long`` runs outside CI: M = 63 with B_max = 40 and M = 64 with B_max = M for
three sweeps, and jobs at M = 64 and at M = 48 (rank 12, 60 dB) with a sweep limit of 15.

Targets
~~~~~~~

``make perf-jev`` runs the latency jobs (M = 64 and M = 32, S = 8, tau = 0, B_max = 16, f = 0, no
backpressure), checks each against the model, and prints the cycles from the descriptor AR
handshake to the record's B response with the phases seen at the port: descriptor, load, compute
(last R beat of R to the first AW of the eigenvectors) and stores. The eigenvalues of these jobs
must lie within 2^-14 lambda_max of the float64 run of the same eight sweeps, which bounds the
drift that a biased rotation would add (design review JR-4), and their distance to eigh is
logged. ``make perf-jev-32``, which is part of ``make test``, runs the M = 32 job only. Lane utilization is inside the engine and is not
measured at the ports.

``make accuracy-jev`` runs the accuracy campaign of the specification on the engine: 200 seeded
covariances (M from 2 to 64, rank from 1 to M, spread up to 60 dB, about one in five with
repeated eigenvalues), S = 8 and tau = 2^-16, each checked against the model as above and
against eigh by the bounds of Engine accuracy, with the misses printed as a list and counted by
bound. ``JEV_SEEDS=0-4`` runs a few seeds. ``make accuracy-jev-model`` runs the same campaign on
the model alone.

Jacobi engine unit tests
------------------------

``make test-jang`` runs the testbench of the rotation unit ``ust_jang`` (``dv/unit/jang``), with
its bound checker. Expected values come from ``jang_ref.py``, which evaluates the threshold test,
the rule that sets c to one and the norm of c and s in exact fractions, and the exact rotation in
float64. Nothing in it reads the design.

.. list-table::
   :header-rows: 1

   * - test
     - cases and checks
   * - ``test_random_rotations``
     - 4,500 column pairs of 2 to 16 complex elements at tau = 0, 2^-16 and 2^-8, with norms up
       to 2^40 apart and a fifth of the pairs nearly orthogonal. The apply flag against the
       threshold test, c = 1 exactly under the tiny-rotation rule and never outside it, c and s
       within 2^-21 of the exact rotation, \|c^2 + \|s\|^2 - 1\| within 2^-22 and its mean within
       2^-25, the ratio within 2^-20, and the off-diagonal a_p'^H a_q' of the rotated pair, formed
       in fractions from the exact Gram entries, within 2^-20 of sqrt(alpha beta)
   * - ``test_special_pairs``
     - d = 0, gamma = 0, a zero alpha or beta beside a small gamma, norms near 2^-126 and near 64,
       d = 0 with gamma far below the norms, pad pairs, both sides of the tiny-rotation boundary
       and both sides of the threshold boundary (thresholds within 3 ulp of it); the same checks
   * - ``test_norms``
     - sigma and 1/sigma within 2 ulp over the whole exponent range, at powers of two and their
       neighbours, and both zero for a zero alpha
   * - ``test_mixed_order``
     - rotation and norm requests interleaved with idle cycles: one result per request, in
       request order, after one fixed latency
   * - ``test_reset_in_flight``
     - a reset with requests in flight drops them, and requests right after it are answered
   * - ``test_chained_rotations``
     - 10^4 rotations at tau = 0 of a 32-column Hermitian matrix with a 40 dB spread, in the
       specification's ordering, the columns rotated in float32 with every product and sum
       rounded as the lanes round them. The Frobenius norm must drift by at most 2^-16 and the
       singular values and final column norms by at most 2^-14 sigma_max

Measured on the present design:

.. list-table::
   :header-rows: 1

   * - figure
     - bound
     - measured
   * - latency
     - fixed
     - 37 cycles
   * - largest \|c^2 + \|s\|^2 - 1\|
     - 2^-22 (4 x 2^-24)
     - 1.39 x 2^-24 (random), 1.37 x 2^-24 (special)
   * - mean of c^2 + \|s\|^2 - 1
     - 2^-25 (0.5 x 2^-24)
     - +0.001 x 2^-24 (random), -0.012 x 2^-24 (special)
   * - c and s against the exact rotation
     - 2^-21
     - 1.49 x 2^-24
   * - ratio
     - 2^-20
     - 1.67 x 2^-24
   * - off-diagonal after rotation, relative to sqrt(alpha beta)
     - 2^-20
     - 1.8e-7
   * - sigma, 1/sigma
     - 2 ulp
     - 1.40 ulp, 0.57 ulp
   * - chained test: Frobenius norm, singular values
     - 2^-16, 2^-14 sigma_max
     - 2^-24.3, 2^-23.2 sigma_max

The checker ``dv/checkers/jang`` asserts that results come back in request order, exactly one
per request and within 64 cycles, that no cycle carries both a rotation and a norm request (or
result), and that a rotation that is not applied is exactly the identity. A copy of the design
with the pair index taken one stage early made its order assertion fail.

``ust_jout`` has no testbench of its own. Its checker ``dv/checkers/jout`` asserts at
``jout_done`` that ``jout_order`` is a permutation of the M columns, that the eigenvalues do not
rise along the ranks (equal ones in column order) and are zero past M - 1, that B_out lies in 1 to
B_max, that the exponent bytes past B_out - 1 are zero, that RANK_DEFICIENT matches the emitted
eigenvalues, and that the results hold after done. It was run in a simulation of ``ust_jout``
alone with a scratch testbench, which is not kept: 60 jobs of M from 2 to 64 passed, and a copy
of the design with the tie order reversed made it fail.

Sweep core testbench
~~~~~~~~~~~~~~~~~~~~

``make test-jrot`` and ``make test-jrot-order`` run ``ust_jseq``, ``ust_jrot`` and ``ust_jmem``
together (``dv/unit/jrot``, top ``tb_jcore``) with the bound checkers of the three units. The
testbench loads A through the load write port and stands in for ``ust_jang`` and ``ust_jout``:
it answers each Gram request after a set latency with (c, s) from its own float64 evaluation of
the specification's rotation rule, rounded to wide, and supplies ``jout_order``, ``jout_inv`` and
B_out for the scale pass, returning credits after random delays. Its model
(``jcore_model.py``) holds the column store, applies the same rotations with the lane arithmetic
of the arithmetic rules, and forms the Gram sums by the fused definition of the
microarchitecture, both bit for bit. On every job the testbench checks:

- every Gram request (pair, pad flag, alpha, beta, gamma) in order, bit for bit;
- every sweep step's pairs against the arrangement rule, and every pair of columns meeting exactly
  once in each sweep;
- no read of a slice whose write is in flight, and no written slice with a nonzero element at or
  above M;
- the record fields (sweeps run, rotations and largest ratio of the last sweep, CONVERGED) against
  the stopping rule applied to the testbench's own rotations;
- every norm request (column, alpha, largest part) and every eigenvector slice of the scale pass,
  bit for bit, and never more than four slices without credit;
- for a converged job scaled by one, the column norms against ``numpy.linalg.eigvalsh`` of the
  loaded matrix within 2^-14 lambda_max;
- a cycle watchdog on every job.

.. list-table::
   :header-rows: 1

   * - test
     - cases
   * - ``test_small_sizes``
     - M = 2 to 9, eight sweeps at the default threshold, each converged and checked against the
       eigenvalues (M' = 2 and the last pair of every step)
   * - ``test_order_every_size``
     - one sweep at tau = 0 at every even M' from 2 to 64 (``make test-jrot-order``)
   * - ``test_masking``
     - M = 13, 37 and 50 with nonzero data past M in every slice and column and in the pad
       column's rows at or above M
   * - ``test_latency_and_credits``
     - rotation latency varying from 40 to 70 cycles, credits returned after up to 20 cycles,
       rank 3 and rank 5 matrices, shuffled ranks, B_out below M and a zero 1/sigma
   * - ``test_reset_mid_job``
     - a reset 300 cycles into an M = 40 job, then an M = 9 job
   * - ``test_step_period``
     - step periods at M = 8, 16, 32, 48 and 64 with the rotation latency of ``ust_jang``, lane
       utilization at M = 64 (at least 90%), eight sweeps at M = 32, and M = 32 with the rotation
       unit ten cycles slower

The checkers ``dv/checkers/jseq``, ``dv/checkers/jrot`` and ``dv/checkers/jmem`` assert that no
slice is read while a write of it is in flight, that the k-th issue of pair i in the sweeps comes
after the k-th rotation returned for pair i, that a returned rotation never overwrites one not
yet used, that no more than four eigenvector slices are outstanding, that Gram requests come for
pairs 0 to P-1 of every step in turn and that no step is owed one when the norm pass starts, that
a rotation and a norm request never share a cycle, and that the load and the sweep never write in
the same cycle.

Two deliberate test bugs, each applied to a copy of one file and run with ``test_small_sizes``,
were caught: a sequencer that issues a sweep pair without waiting for its rotation failed
``a_rotation_ready`` at the first pair of step 1, and lanes that take the bubble's second Gram
operand from the wrong held slot failed the testbench's Gram comparison at pass 1.

At the top level (``make perf-jev``, with ``ust_jang`` answering after 34 cycles) the latency jobs
took 68,321 cycles at M = 64 and 17,909 at M = 32, against 75,000 and 24,000.

Results of the engine's tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on the engine as merged at commit cc3673f, on a machine shared with other
simulations, so the run times are those of a loaded machine.

.. list-table::
   :header-rows: 1

   * - target
     - outcome
   * - ``make model-test-jev``
     - 111 passed
   * - ``make test-jev``
     - 15 of 15 passed, 550 us of simulated time in 676 s
   * - ``make perf-jev``
     - M = 64: 68,321 cycles against 75,000 (descriptor 3, load 525, compute 67,535, stores
       258), eigenvalues within 6.3e-6 lambda_max of the float64 run. M = 32: 17,909 cycles
       against 24,000 (descriptor 3, load 141, compute 17,631, stores 134), within 7.3e-8
   * - ``make accuracy-jev-model``
     - 31 of 200 jobs within every bound, in float64 and with the wide rounding, a listed miss
   * - ``make accuracy-jev``
     - 124 of 200 seeds on the engine of commit 89ab1ba before it was stopped for time: 21
       within every bound, as for the model (see the README's known issues)
   * - ``make test-jev-long``
     - 2 of 2 passed. The M = 64 job and the M = 48 job (rank 12, 60 dB) converge after 13
       sweeps, as the model does


CI runs
-------

``.ci/run`` runs ``make ci`` on a clean clone with one make job for each core, so every check of
both blocks draws on one pool of jobs. A parallel make cannot shorten a job that is one
simulation, so the longest cocotb modules run in parts. Each part is a simulation of its own,
with its own build folder, and runs a subset of the module's tests chosen by
``COCOTB_TEST_FILTER``. The last part of each module runs every test that the others do not name,
so every test runs exactly once and a new test cannot be left out.

.. list-table::
   :header-rows: 1

   * - module
     - targets
     - tests in each
   * - ``test_top``, large build
     - ``test-top-uniform``, ``test-top-corner``, ``test-top-rest``
     - 1, 5, 5
   * - ``test_jev_top``
     - ``test-jev-sizes``, ``test-jev-corner``, ``test-jev-rest``
     - 1, 3, 13
   * - ``test_system``, large build
     - ``test-system-traffic``, ``test-system-rest``
     - 3, 3
   * - ``test_system``, small build from a random start
     - ``test-system-random-traffic``, ``test-system-random-rest``
     - 3, 3
   * - ``test_review``, large build
     - ``test-review-case1``, ``test-review-case2``, ``test-review-case3``,
       ``test-review-latency``, ``test-review-util``, ``test-review``
     - 1, 1, 1, 1, 1, 5

``make test-top``, ``make test-jev``, ``make test-system`` and ``make test-system-random`` run all
of their parts, and so does a mutant row that names ``test-jev``. Every part fails on a failed
test, on a results file without a test and on a non-zero exit of the simulator, as the whole
module did. In a run from a random start, the first test of each part is the one that starts
from the random state. ``CI_LONGEST`` in the Makefile names the longest jobs first, so that make
starts them first, and the Verilator model of ``test-top-verilator`` is compiled with jobs of its
own, as the coverage models are.

The closing count of ``make test`` reads the results file of every build folder that its targets
write, and no other, so that a folder left by another target (an accuracy shard or a latency run)
is never counted. ``.ci/run`` reads the same files and those of the coverage runs through
``make ci-results``. A listed file that is missing fails the count.

The run times below were measured on an 8-core host that other simulations kept at a load of 19
to 31, so they are longer than on an idle host, and a test's time varied by a factor of two or
more from run to run. Alone means the target ran by itself with ``make -j1``, one target at a time, on the
tree before the split (commit 0770b29). The parts ran in ``make -j3 test`` on commit f817a66, and
the parts of ``test_system`` with ``make -j1`` on commit 8394fd9 beside it.

.. list-table::
   :header-rows: 1

   * - target
     - tests
     - wall time
   * - ``test-top`` (one simulation, alone)
     - 11
     - 1,471 s
   * - ``test-top-uniform``, ``-corner``, ``-rest``
     - 1, 5, 5
     - 410 s, 480 s, 582 s
   * - ``test-jev`` (one simulation, alone)
     - 15
     - 945 s
   * - ``test-jev-sizes``, ``-corner``, ``-rest``
     - 1, 3, 11
     - 308 s, 502 s, 699 s
   * - ``test-review`` with case 3 (alone)
     - 6
     - 1,342 s
   * - ``test-review-case3``, ``test-review``
     - 1, 5
     - 652 s, 764 s
   * - ``test-system-random`` (one simulation, alone)
     - 6
     - 423 s
   * - ``test-system-random-traffic``, ``-rest``
     - 3, 3
     - 169 s, 171 s
   * - ``test-system`` (one simulation, in ``make -j3 test``)
     - 6
     - 799 s
   * - ``test-system-traffic``, ``-rest``
     - 3, 3
     - 348 s, 480 s
   * - ``test-review-case1``, ``test-review-case2``
     - 1, 1
     - 874 s, 882 s
   * - ``test-jrot-order``
     - 1
     - 1,025 s
   * - ``test-top-verilator``, model compiled with 2 jobs of its own
     - 1
     - 1,506 s

In the CI run on d03a886 (``.ci/run``, 8 jobs, 3,086 s, before the split), the longest jobs were
the engine's mutant runs (2,426 s, 1,050 s of it one run of ``test-jev`` on mutant row 7),
``test-top-verilator`` (1,943 s, of which 1,375 s went to compiling its model from the shared
pool of jobs), ``test-top`` (1,278 s), ``test-jrot-order`` (1,165 s), ``test-jev`` (1,060 s) and
the coverage run of the sweep core (970 s). Its jobs took about 22,300 s in all, so on that host
the run could not have ended much before 2,800 s in any order. With the long modules in parts, ``.ci/run`` took 2,854 s
on d69071b beside other runs and 2,161 s on e679695 with the host nearly to itself.
