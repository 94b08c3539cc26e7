Design review
=============

The plan was reviewed before design work by working concrete cases through it: ordinary jobs,
limits, errors and resets in mid-operation, and the cycle budget recomputed. A second reading of
the plan added three cases on the search bounds and the weight factor. Each row below gives the
failing case, its severity, the fix now in the specification (or why there is none), and the test
or run that covers it. Top-level tests are named as module and test (``test_review`` runs on the
large build), unit tests by the unit's make target and test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - K = 16, N_k = 4, d_k = 1, M = 64, P = 1, sigma^2 = 3.2 (-5 dB), 40 dB user spread, I = 8,
       R = 6. A weak user is being switched off, lambda_min(B) is about 1e-20 lambda_max, and at
       mu = 1.8e-18 the two terms of p(mu) agree to 5e-9. The sign of p is noise, the probe reads
       feasible, and V leaves the update at 6.7e13 P.
     - high
     - A probe with ||Y||^2 > 2^16 P is infeasible, and V is scaled to P whenever mu > 0.
     - ``test_review.test_case1_unit_budget`` (I = 8, power of the emitted V and the WSR
       sequence against the model); ``test-pwr`` ``test_y_above_budget``
   * - 2
     - The same shape with P = 1024 and sigma^2 = 3.2 P. The smallest pivot is 1.3e-37,
       ||X_0||^2 saturates, the tangent bound lands above the root and every probe reads
       feasible, so power ends at 0.54 P.
     - high
     - Saturation of a norm or of p makes the probe infeasible, and the fallback lower bound is
       used.
     - ``test_review.test_case2_large_budget``; ``test-pwr`` ``test_saturated_norm``
   * - 3
     - A mixed job (one user with N = 1, d = 1 beside two with N = 2, d = 2), M = 8,
       sigma^2 = P, 40 dB spread, R = 6. The bracket spans up to 128 octaves, power ends as low
       as 0.9585 P and the WSR falls up to 2.3% between iterations.
     - high
     - The scale pass carries V to P whenever mu > 0. The bracket width is stated correctly
       (about 0.75% of mu for 30 octaves after 6 rounds).
     - ``test_review.test_case3_mixed`` (four seeds); the power and WSR invariants on every job
       of every top-level test and of the accuracy run
   * - 4
     - Two users with identical channels. At mu = 0 the second pivot is rounding noise, and the
       search can settle where the pivot is near zero, emitting a V that is mostly rounding
       error.
     - high
     - A pivot at or below 2^-14 of its row's starting diagonal is a failure. The lower bound
       after a failure is taken from the small diagonals (row 13 below).
     - ``test_top.test_corner_jobs`` (identical channels against the model); ``test-chol``
       ``test_pivot_fail`` and ``test_absent_beside_failing_pivot``
   * - 5
     - The solver storage is 1R1W per slot, but a row update read both its target row and the
       pivot row, so two operations a cycle needed four reads and a round took about 591 cycles.
     - high
     - Each probe's pivot row is held in a register at the pivot unit, and the two operations of
       a cycle come from different probes.
     - ``test-chol`` ``test_round_cycles`` measures the cycles of a round of three probes (520 at
       L = 16 against 530)
   * - 6
     - WSR_1 = 10.0, WSR_2 = 9.9, threshold 2^-7. The convergence test and the guard both fire
       with different V to emit, and convergence alone would report a 1% fall.
     - medium
     - The guard is tested first, and convergence only when the guard passes.
     - ``test-user`` ``test_guard_and_convergence`` with falls just outside and inside 2^-10;
       ``test-ctl`` ``test_stop_rules``; ``test_closure.test_start_v_by_guard`` (a guard stop with
       the threshold at 0 and at 2^-7, where convergence would also fire)
   * - 7
     - ust_user at one user per 128 cycles leaves a tail of at least 256 cycles after HV, and at
       M = 32 the array idles half the time.
     - medium
     - ust_user must finish one user of 4 rows and 16 layers every 64 cycles.
     - ``test-user`` ``test_pace`` (48.8 cycles a user and a tail of 246 cycles against 250, both
       met); ``test_review.test_latency_full_size``
   * - 8
     - Reset pulsed in mid-burst. If the interconnect were not reset with the block, stale beats
       and responses would reach the next job.
     - medium
     - rst_n is also the ARESETn of both AXI ports, and the tests reset the memory model with the
       block.
     - ``test_system`` resets in mid read and mid write burst and
       ``test_review.test_reset_during_search``, each with a register access in the first cycle
       after reset and a job checked end to end
   * - 9
     - A descriptor pushed at a misaligned address, or with a misaligned record address, could
       not have its record written.
     - medium
     - A misaligned push is refused with SLVERR. A misaligned record address retires through
       the completion FIFO only, with its own reason.
     - ``test-ctl`` ``test_push_refused`` and ``test_rejects`` (every reject reason followed by
       a good job); ``test_top.test_refused_pushes`` and ``test_top.test_rejects_then_good``
   * - 10
     - M = 4, L = 1 in the large build: V is 16 bytes, and a full-strobe beat writes past it.
     - medium
     - Write strobes cover exactly the bytes of V and of the record.
     - ``test-dma`` ``test_store_v`` (the store footprint at every M from 4 to M_max with every
       L from 1 to L_max); the footprint check of every top-level job
   * - 11
     - The bracket width after six rounds was quoted as under 0.6%, where the pattern is linear
       in the mantissa within an octave and the true figure is about 0.75%.
     - low
     - Figure corrected.
     - none beyond row 3
   * - 12
     - The emitted V_I is never rated by the block, so with I = 1 the only WSR reported is that of
       the start V.
     - low
     - Not adopted. Rating V_I costs one more HV sweep and user pass, about 2,500 cycles, which
       the latency target cannot carry. The specification says which V each WSR rates.
     - ``make accuracy`` rates every emitted V in float64
   * - 13
     - P = alpha = sigma^2 = 1, a far user and a near user in one direction with Gram block
       [1, 2^10; 2^10, 2^20]. Probe 0 fails on row 1, and 2^-13 of that row's diagonal puts
       mu_lo at 128, far above the root near 2, so a third user 40 dB down is no longer nulled.
     - high
     - After a pivot failure mu_lo is 2^-14 of the smallest diagonal of B among the rows up to
       and including the failing one.
     - ``test-pwr`` ``test_identical_channels``; ``test_review.test_case13_aligned_users``
   * - 14
     - Two single-antenna users with identical channels, ``|h|^2`` = alpha = sigma^2 = 1, P = 2^20,
       low-power warm start. mu_lo is clamped down to mu_hi = 7.2e-7, where the second pivot is
       still below its limit, so every probe is infeasible and the plan gives no outcome.
     - high
     - When probe 0 is infeasible mu_hi is raised to at least 2^-13 of the largest diagonal of
       B, where every pivot passes. If the final probe is still infeasible the job stops with
       SEARCH_FAIL and emits the V that entered the iteration.
     - ``test-pwr`` ``test_identical_channels`` and ``test_search_fail``;
       ``test_review.test_case14_identical_single_antenna``
   * - 15
     - A user with N_k = d_k = 2 and two equal channel rows at 54 dB SNR. W's diagonal rounds to
       2^24, and the first pivot of C_k cancels to 0 where the true value is 2, corrupting T_k
       and the rate.
     - high
     - The pivot is computed without cancellation as ``1 + |c|^2 + ||z_1 - c z_2||^2``,
       c = z_2^H z_1 / W_22.
     - ``test-user`` ``test_aligned_rows``; ``test_review.test_case15_equal_rows`` (every check
       but mu); ``test_review.test_case15_mu`` (the job with its mu)

Two later changes of the architecture were reviewed the same way, each from the requirements, the
interface specification and the microarchitecture alone: the solver in reciprocal form, and the
DMA with separate read and write command streams. Their cases follow.

Solver in reciprocal form
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - L = 2, A = [2, 1; 1, 2], D = I. Row k of Y is written into X row k on lanes 0 to k only,
       so the lanes above k would start the back substitution with the scaled row or with the
       rows of an earlier probe or of the time before reset, and x_0 would read 2/3 where it is
       -1/3.
     - high
     - Stated and kept. Row k of Y is written into X row k in full, with +0 on lanes k + 1 and
       up.
     - ``test-chol-review`` ``test_x_rows_first_probe_after_reset`` (slot storage from a random
       state) and ``test_x_rows_stale_slot``
   * - S2
     - The elimination product conj(a_ki) a_kj is formed at full scale and q = 1/d flushes above
       2^126, so A is handled only within about 2^63 either way. B = 2^-70 [1, 1; 1, 1] reads as
       feasible, B = 2^70 [1, 0.5; 0.5, 1] fails its pivots at every mu, and at 2^126 the second
       pivot comes out 12.5% high with no flag. The scale of B follows alpha, which the
       specification only requires to be positive.
     - medium
     - The complex product and the reciprocal carry a 10-bit exponent inside the solver, and only
       the fused multiply-subtract's result is flushed or saturated to the wide format.
     - ``test-chol-review`` ``test_range_tiny_identical``, ``test_range_tiny_correlated``,
       ``test_range_large_b``, ``test_range_top_diagonal``; ``test-lib`` ``test_mul_x``,
       ``test_add_x``, ``test_cmul_x``, ``test_fms_x``
   * - S3
     - The specification formed reciprocals as rsqrt(x)^2, had no fused operation, and the
       documents gave three different rules for an infeasible probe.
     - medium
     - The specification states the reciprocal beside the reciprocal square root (within 1 ulp),
       the fused multiply-subtract with one rounding and its special values, and one rule for an
       infeasible probe, which the solver now follows alone.
     - ``test-lib`` ``test_recip_rsqrt`` and ``test_fms``; ``test-chol-review``
       ``test_infeasible_rule``
   * - S4
     - A lone probe at L = 13 or more grants a back-substitution op every cycle, so x rows could
       wait for the X write port faster than one holding register drains them.
     - medium
     - Stated. The first op of a back step is not written to the slot, so at most one x row waits
       in the hold register for the write port.
     - ``test-chol-review`` ``test_lone_probe_long_back`` at L = 13 to 16
   * - S5
     - The row unit was said to update every lane, while lanes k + 1 to i of row i hold entries
       of Y that step k must leave alone.
     - low
     - Stated. Each op masks lanes k + 1 to i to a zero product, so they pass unchanged.
     - ``test-chol-review`` ``test_row_lane_mask`` at L = 3 and L = L_max with two-stream users
   * - S6
     - A round starts its probes in three consecutive cycles, and the document did not say which
       starts join a shared load. A probe that missed it would stretch the round at L = 16 to
       about 560 cycles.
     - medium
     - Stated. Starts in the cycle of the first start and the next two join the load, and unit 0 is
       reserved while the load issues rows.
     - ``test-chol-review`` ``test_shared_load_members`` and ``test_shared_load_round_cycles``
   * - S7
     - The small build's round at L = 8 was quoted as about 260 cycles, where the schedule gives
       265 to 267.
     - low
     - Figure corrected to the measured 269 cycles.
     - ``test-chol-small`` ``test_round_cycles``
   * - S8
     - The start of x_(L-1) and the case L = 1 were not described.
     - low
     - Stated. x_(L-1) enters the scaler from the scaled last row, and at L = 1 no row op and no
       fetch runs.
     - ``test-chol-review`` ``test_three_probes_l1``
   * - S9
     - The reset text said the search restarts, where a reset drops the job, and the clearing of
       the norm accumulators at a probe start was not stated.
     - low
     - Corrected. A reset drops the job and no search starts, and each probe start clears its norm
       accumulators and per-probe registers.
     - ``test-chol-review`` ``test_reset_then_start``
   * - S10
     - The phrase "with the same L" implied an L per probe, while every probe takes L from the
       job context.
     - low
     - Stated.
     - none (wording)

DMA command streams
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A warm-start job B has its H read throttled past the completion of the job before it. If
       the fetch took the descriptor of the job after B before B asked for its V, the reads would
       reach the port as H of B, descriptor of C, V of B.
     - medium
     - The running job carries a flag that its reads are done. The fetch reads only while that
       flag is set or no job runs, and a job is handed over only after its descriptor read,
       validation and H read.
     - ``test_order.test_reads_in_order_late_push`` and ``test_reads_in_order_early_push``; the
       control checker's read-order property; the ``ust_ctl`` proof
   * - D2
     - Job A writes its V at X and the next job, or the one after it, warm-starts from X, while
       the specification called reads unordered against the writes of other jobs.
     - medium
     - The order is stated. A warm-start V read follows every write response of every earlier
       job, and every read follows every write response of the job two places before it. Only
       the descriptor and H reads of the next job are unordered against the writes of the job
       before it.
     - ``test_order.test_warm_start_from_previous_output``
   * - D3
     - The bytes read for H and a warm-start V were not specified, so a testbench could not
       predict the read bursts or a read error past the end of a matrix.
     - medium
     - The 64-byte exponent area is read whole, then element beats through the one holding the
       last element byte, split at 16 beats and at 4 KB. The descriptor read is 320 bytes.
     - ``test-dma`` ``test_read_footprint``; the read-burst checks of ``test_order``
   * - D4
     - The word transfer stood for a DMA command, which reads as an AXI transfer.
     - low
     - The specification lists the memory commands and counts an error on any beat as an error
       of its command.
     - none (wording)
   * - D5
     - The reset text said a dropped job writes nothing, while some of its V or record beats may
       already have been accepted.
     - low
     - The output V and record of a dropped job may be partly written, no other byte is, and
       software must not read them.
     - none (wording)
   * - D6
     - A V store samples the column exponent trackers two cycles after it starts, and a tracker
       shows a write four cycles after its request, so a late write could be missed.
     - low
     - The sequencer leaves two cycles of margin, so no change was needed. The constraint is
       stated and checked.
     - store exponent properties of the top-level checker, in every top-level test, seen to fail
       after the array's checker on the planted fault ``rescale_done_early``
   * - D7
     - The two H buffers were not stated to sit in separate one-port banks, which the prefetch
       during compute relies on.
     - low
     - Stated. Each H buffer is a region with its own banks.
     - one-port property of the memory checker, in ``test-mem`` and every top-level test, seen to
       fail on the planted fault ``h_read_any_buffer``
   * - D8
     - The record of a job that never computes had no stated mu, iteration count or status bits,
       and nothing said when a write response makes the record visible.
     - low
     - For REJECTED and READ_ERROR the record carries mu = 0, n = 0, zero words 4 to 15 and status
       bits 16 to 21 clear. Visibility after the write response depends on the interconnect,
       because the master writes bufferable.
     - the full record comparison of every top-level error test

Solver retiming
---------------

The retiming of the solver for 400 MHz was reviewed from its timing structure in the
microarchitecture alone, and each case was then settled against the RTL. None needed a change of
the RTL. The forward and back targets, the back multiplier, the load pick at the output and the
crediting of diagonals to probes are also checked by assertions bound to every solver engine, which
run in every solver unit test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - Lone probe at L = 16, P_4 landing at cycle 74. The first op of step 4 (target 5) is
       granted at 73, and if ``chol_soon_target`` held 5 only from 74, the grant would either wait
       (a 13-cycle pivot loop, about 457 cycles a probe) or look up the scoreboard bit of row 4
       while it takes row 5. With the second op of step 13 held back by contention, row 15 would
       then be read before its write of step 13 lands.
     - medium
     - None needed. ``chol_soon_target`` is loaded every cycle from the row two stages ahead of
       the output of the fused multiply-subtract, so it holds k + 1 in the cycle before P_k lands,
       the cycle of the grant. ``chol_fwd_wait_i`` takes that value in the same cycle for a step
       that must wait. The loop is 12 cycles once step k - 1 has issued its L - k ops, so at
       L = 16 the landings are 15, 14 and 13 cycles apart after P_1, P_2 and P_3 and 12 apart
       from P_4 on.
     - ``test-chol-timing`` ``test_landing_spacing`` (every landing and first grant, L = 16 and
       L = 8, 445 and 233 cycles); ``test_round_late_second_op`` (second op of step 13 granted 17
       cycles after P_13 lands, all three results against the model); ``soon_target_ready``,
       ``new_step_takes_next_row``, ``forward_target_free``
   * - T2
     - The first target at the ends: k + 1 = 16 at the last pivot of L = 16, L = 1, step 0, and
       the first target of a back step.
     - low
     - None needed. Row indices are five bits wide, so k + 1 = L is held and ends the step with no
       op. Step 0 takes its target from the load's row 0 in the same way. A back step's first
       target, row s - 1, is formed from the held step register rather than taken early.
     - ``test-chol`` ``test_solve_sweep`` (L = 1 to L_max); ``last_pivot_has_no_target``,
       ``back_target_free``
   * - T3
     - Probe A starts at c and probe B at c + 4, so B waits for a second load. A's B_15,15 is in
       ``chol_bd_*`` when B's row 0 arrives. Crediting by the live load set would drop B_15,15
       from A's trace and count it twice in B's.
     - medium
     - None needed. Each GRAM row carries its owners through the read, and ``chol_bd_*`` is kept
       per probe from the arrival gated by those owners. The running maximum restarts on the
       probe's own row 0. The second load leaves one idle cycle after the first, so B's row 0
       arrives a cycle after A's B_15,15 is in ``chol_bd_*``, and that nearest case is the one
       tested.
     - ``test-chol-timing`` ``test_trace_across_loads`` (B 1, 4, 8, L, L + 1 and L + 2 cycles
       behind A, trace and maximum diagonal of both probes against the model);
       ``diagonal_in_order``, ``every_diagonal_credited``
   * - T4
     - A reset in the middle of a probe, with a start in the first cycle after it. A stale valid
       bit of ``chol_bd_*`` would add a diagonal to the new probe's trace.
     - medium
     - None needed. The valid bits of ``chol_bd_*`` and of the load pipeline are reset, and the
       pick registers have reset values, so no diagonal reaches the new probe.
     - ``test-chol-timing`` ``test_start_after_reset`` (reset 2 to 120 cycles into a probe);
       ``diagonal_not_at_start``
   * - T5
     - If the pivot test were held in one register loaded every cycle, the load rows landing
       after P_0 would overwrite the test that the output pick uses 7 cycles later.
     - medium
     - None needed. The test result travels down the pivot unit's pipeline with its row and valid
       bit, and the scale pick is decided from that stage.
     - ``test-chol`` ``test_pivot_fail``, ``test_absent_beside_failing_pivot``
   * - T6
     - A back op whose multiplier is read after the fetch queue pops at its grant would take the
       multiplier of the next op.
     - medium
     - None needed. The multiplier is taken from the queue head in every cycle the back op is
       requested, the grant cycle included, and the queue moves at the grant's clock edge.
     - ``back_multiplier_of_grant``; the X results of every solver unit test

Search after release 1.0
------------------------

Two cases found after release 1.0, one by the accuracy run and one by reading the solver, changed
the specification's search rules. They were reviewed from the requirements, the interface
specification and the microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - Z1
     - Accuracy seed 91. A user whose rate has fallen to zero leaves its rows of G so small that
       its diagonal of B underflows to zero in the wide format. Probe 0 fails its pivot test on
       that row, the fallback lower bound is zero, and a search of one or two rounds ends at the
       upper bound (iteration 6: mu 1.33 against 0.49 in float64), although the layer cannot
       change V = G^H X.
     - high
     - A layer whose diagonal of B is zero is absent from the search. Its row and column of A are
       those of the identity and its row of D is zero, so its rows of Y and X are zero, its pivot
       never fails, and the bounds are formed without it. When every layer is absent, mu = 0.
     - ``test-chol`` ``test_absent_layers`` (mu = 0 and mu > 0 against the model) and
       ``test_absent_beside_failing_pivot``; ``test_closure.test_zero_channel_user`` and
       ``test_closure.test_switched_off_user`` in both builds; accuracy seed 91
   * - Z2
     - A probe whose factorization saturates an intermediate that never reaches X or a norm (a
       saturated entry of U that multiplies a zero entry of z) reads feasible, so the search can
       choose a probe whose X does not solve its system.
     - medium
     - Any saturated value written or landed by a probe makes it infeasible, through a sticky
       flag per probe, pipelined off the write and landing paths.
     - ``test-chol`` ``test_saturated_factor`` (every slot, alone and in interleaved rounds);
       mutant row 40

Search over the whole range
---------------------------

Scaling every channel row by 2^s and the budget by 2^-2s leaves a job unchanged, but two sums of
squares of the search then left the wide range. The first two rows below are those cases, and the
change they led to holds the sums of squares and the search's scalars in the extended format, with
a scale factor outside the wide range applied in two passes. The change was then reviewed from the
requirements, the interface specification and the microarchitecture alone, by working extreme but
legal jobs through it. Its cases are the rows R1 to R3, which the change did not close. R1 and R2
are closed by the scaling of the next section.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - M = 8, K = 2, I = 2, R = 3, channel rows raised by 2^40 and P lowered by 2^80. ||X_0||_F^2
       (about 2^-160) flushes, mu_lo saturates and is clamped to mu_hi, and every probe runs at
       mu_hi (mu 5.2e25 against 5.2e24, the rate of the emitted V 2% to 43% low), with status OK.
     - high
     - The solver's ||Y||_F^2, ||X||_F^2, ||D||_F^2 and tr(B) are summed in the extended format,
       and the bounds, p and its comparisons are formed at that range. Only mu_lo, mu_hi and the
       scale factor are rounded to wide.
     - ``test_range.test_search_norm_below_range`` in both builds; ``test-pwr``
       ``test_scaled_channel`` and ``test_budget_at_top`` (since the scaling below, with the
       norms arriving times 2^2c); ``test-chol`` ``test_norm_range``
   * - S2
     - A warm start whose V parts are near 2^66, or a matched-filter start of rows near 2^62. The
       power of V saturates, rsqrt gives +0, the scale factor is zero and an all-zero precoder is
       emitted with status OK.
     - high
     - The array's power sum is held in the extended format, and the scale factor sqrt(P / p) is
       formed there. A factor outside the wide range is applied in two passes, by 2^e and then by
       f 2^-e.
     - ``test_range.test_start_power_above_range`` and ``test_range.test_two_pass_scale`` in both
       builds; ``test-mac`` ``test_power_range``; ``test-pwr`` ``test_scale_extended``;
       ``test-ctl`` ``test_split_scale``
   * - R1
     - M = 4, two single-stream users, rows near 2^32, sigma^2 = 2^-62, P = 2^-126, matched-filter
       start, R = 6. B's diagonal is near 2^127, so X is near sqrt(P / B), about 2^-127, and its
       parts flush in the wide solver storage. p is then read as ||Y||_F^2 alone, every round keeps
       its top quarter, the final X is zero and V_2 = G^H X = 0 with mu > 0. With P = sigma^2 =
       2^-124 only part of X flushes, and the WSR after the update is 5% low.
     - high
     - Fixed by the solver's scaling of D by 2^c (row P4 below).
     - ``test_range_solver`` (row P4)
   * - R2
     - M = 4, two single-stream users, rows near 2^-10, sigma^2 = 2^107, alpha_k = 2^127,
       P = 1.5 2^127. At the root of p(mu) = P, ||Y||_F^2 is 2^128.2 with no element of A, Y or X
       above 2^64, but a norm above the largest wide value makes a probe infeasible, so every
       probe fails and the job ends with SEARCH_FAIL and V_1.
     - medium
     - Closed by the solver's scaling (row P4 below): the rule now reads the norms times 2^2c,
       and a feasible probe has a scaled ||Y||_F^2 of at most 2^18, so such jobs complete.
     - ``test_range.test_norm_above_range_in_scaled_range`` (norms above the wide range with
       the channel at 2^-40 and P = 2^80, and with the channel at 2^-110 and P = 2^100, held
       times 2^2c, so both jobs complete).
   * - R3
     - Predates the change. alpha_k = 2^-126 for both users of an ordinary job, or a warm start
       whose parts are near 2^-70 with P = 1. Every real square of an element of G flushes, so
       B_ll = 0, the layers are absent, mu = 0 and an all-zero V is emitted. The same job with
       alpha_k = 1 reaches a WSR of 2.81.
     - medium
     - None in this revision. The diagonal of B is a wide value, and the absent-layer rule follows
       it. A fix would normalise the weights by a common power of two and scale a warm start up
       toward P as well as down. Listed in the known issues.
     - none

Scaled user unit and solver
---------------------------

After the change above, legal jobs high or low in the exponent range still lost a user, a rate
or the precoder in three places: products of unscaled rows in the user unit, R'_k itself above
the wide range, and X in the solver's rows (R1). The change that followed multiplies each user's
rows of HV by 2^-s_k and sigma_k^2 by 2^-2s_k as they enter the user unit, and the solver's
right-hand side D by 2^c with c taken from P, as the section Number formats of the interface
specification states. It was then reviewed from the requirements and the specification alone, by
working extreme but legal jobs through it, and the user unit's microprogram, the lane array and
the solver were read for products that can still leave the wide range while the quantities they
form do not. Rows P1 to P4 are the cases that led to the change, rows Q1 to Q10 those of the
review and the reading.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - M = 6, a two-row and a one-row single-stream user, rows at 2^65, sigma^2 near 8e36,
       P = 0.435. The lone single-stream form forms the last pivot of R'_k times W_k, which
       saturates near 5.7e38, so T_k and that user's column of V are zero while W_k and the rate
       are right.
     - high
     - The user unit works on the scaled rows and noise, so that product is bounded by the
       scaled noise times (1 + INR)(1 + SNR).
     - ``test_range_user.test_lone_user_noise_times_weight_above_range`` in both builds;
       ``test-user`` ``test_lone_user_num_range``
   * - P2
     - A four-row user whose row 3 of HV lies near 2^64. Its square, the lone form's sum and W_k
       saturate, and WSR_1 reads as saturation.
     - high
     - As P1.
     - ``test_range_user.test_four_row_user_square_above_range`` in both builds
   * - P3
     - Two two-stream users with sigma^2 near 1e38 and rows at 2^66 to 2^68. R'_k reaches 3e39,
       above the wide range, its pivots saturate, their reciprocal square roots are +0, and every
       rate and the emitted V are zero with status OK.
     - high
     - As P1. The factored matrix is R'_k 2^-2s_k, and a saturated pivot of it sets NUMERIC.
     - ``test_range_user.test_interference_above_range`` in both builds; ``test-user``
       ``test_noise_range_ends`` and ``test_numeric_saturated_pivot``
   * - P4
     - R1, and the jobs of an ordinary channel raised by 2^60 or 2^62 with P lowered by 2^120 or
       2^124. X lies near 2^-120 and its smaller parts flush, so mu, the rates and the emitted V
       follow the flushed values (or the guard stops the job).
     - high
     - The solver takes D times 2^c, c = -floor(e_P / 2), so X is held near the reciprocal of G's
       scale. The search compares with P 2^2c, and the scale check after the search removes 2^c.
     - ``test_range_solver.test_solver_x_near_bottom_s62``, ``test_solver_x_near_bottom_s60``,
       ``test_scaled_job_keeps_its_outcome`` and ``test_inactive_constraint_far_budget`` in both
       builds; ``test-pwr`` ``test_budget_scaled``, ``test_scale_after_inactive_search``,
       ``test_scale_start_checks`` and ``test_scale_after_active_search``
   * - Q1
     - M = 4, two single-stream users, sigma^2 = 2^-126, interference near 2^4, P = 1. The
       scaled R'_k is near 2^130, its first pivot saturates and the user's rate and column of V
       are zero, where the unscaled R'_k was held.
     - medium
     - s_k follows the largest part of the user's rows as well as the noise, bounded so that the
       scaled noise stays at or above 2^-100 (Number formats). Here h_k + 4 is about 6 and the
       last term is floor((e_k + 100) / 2) = -13, so s_k = -13 and the scaled R'_k lies near
       2^30. Under that rule a pivot of the scaled R'_k saturated only where the diagonal of R'_k
       lay more than 2^226 above the noise (U6).
     - ``test_range_user.test_fixed_two_user_job``, ``test_noise_far_below_interference``,
       ``test_row_without_interference`` and ``test_strong_interference_in_scaled_range`` in both
       builds; ``test-user`` ``test_interference_2_129_above_noise``,
       ``test_zero_interference_row_beside_2_129`` and ``test_pivot_in_range_by_row_scale``
   * - Q2
     - M = 4, one user, sigma^2 = 2^-60, rows near 2^29, a warm start of power 2^-100 and
       P = 2^40. The search ends at mu = 0 with p(0) near 2^-100, so X 2^c lies near 2^-130 and
       flushes, and V_2 is zero with status OK (NONMONOTONE with I = 2).
     - high
     - Probe 0 runs once more with the scale taken from p(0) when 0 < p(0) < 2^-64 P, and that
       run's X and scale are used. An infeasible second run fails the search.
     - ``test_range_solver.test_second_run_lone_user`` and ``test_second_run_two_users`` in both
       builds; ``test-pwr`` ``test_probe0_repeat`` and ``test_probe0_no_repeat``
   * - Q3
     - alpha_k = 2^-126 and sigma^2 = 1.5 2^127 with rows at 2^126. T_k is near 2^-127, below
       the wide range, so it flushes as it leaves the unit, the layer is absent and V is zero.
     - medium
     - Not changed. T_k itself lies below the wide range. Same family as R3, listed with it.
     - none
   * - Q4
     - The README's statement that a job keeps its outcome when its channel is scaled by 2^s and
       its budget by 2^-2s. B and mu scale by 2^2s, so at s = 62 a job whose B or mu_hi reaches
       16 at s = 0 saturates, and at s = -60 the Gram products lie near 2^-126 and flush.
     - medium
     - The README states the statement's range (while G, B and mu stay inside the wide range).
     - ``test_range_solver.test_scaled_job_keeps_its_outcome`` (s = 0, 30, 60, 62 and -60)
   * - Q5
     - One user with an SNR of 2^255. W_k saturates, and the rate reads as saturation.
     - low
     - Not changed. W_k itself lies above the wide range, outside the range the specification
       states. Listed in the known issues.
     - none
   * - Q6
     - The pass at mu = 0 decided by a factor that rounds to one instead of by p against
       P 2^2c, which differs from the earlier rule for p near P.
     - low
     - The check compares p with P 2^2c exactly and uses 2^-c when p is not above it.
     - ``test-pwr`` ``test_scale_after_inactive_search``
   * - Q7
     - The bit-for-bit claim assumed that scaled values never flush where unscaled ones do not,
       and that the reciprocal square root follows an even power of two exactly.
     - low
     - The specification states both: the claim holds except where a value, scaled or not,
       leaves the range, and the reciprocal square root rule includes the even-power property.
     - ``test-lib`` (the even-power test of the reciprocal square root)
   * - Q8
     - K = 2, N = (1, 4), d = (1, 1), sigma^2 = 2, user 1's own layer at an SNR of 2^64 and user
       0's layer on its row 3 at an INR of 2^64. The lone form's product of the last pivot and
       W_k saturates, and T_1 is zero with no flag.
     - medium
     - s_k follows the largest part of the user's rows (h_1 = 32 here, so s_1 = 36), which keeps
       every scaled part below 2^-3 and the diagonal of the scaled R'_1 below 5. NUM = p_3 W_1
       then lies near 2^57 and T_1 is held. NUM can saturate only beyond the range that the
       specification states (W_k below 2^125 and W_k times the largest diagonal of R'_k below
       2^224 sigma_k^2), and NUMERIC is set when it does.
     - ``test_range_user.test_lone_form_snr_and_inr_of_2_64`` in both builds; ``test-user``
       ``test_lone_user_snr_inr_2_64_held`` and, beyond the range, ``test_lone_user_num_saturates``
   * - Q9
     - M = 4, K = 2, N = (2, 1), sigma^2 = 2^-80, P = 2^-80, rows of user 0 [2^89, 0, +-1, 0] and a
       warm start near 2^-40. T_0 cancels the strong part common to both rows, so the real
       products of G = T H saturate where G is near 2^41, G and B saturate, and the job ends with
       SEARCH_FAIL.
     - medium
     - Not changed (the lane array forms each real product at the wide range). The outcome is
       flagged. Listed in the known issues.
     - none
   * - Q10
     - A replaced pivot of R'_k: with 16 nearly collinear layers near 2^40, values of the user unit
       reach 2^132 within the other limits that the specification states.
     - low
     - The specification's range statement requires that no pivot is replaced.
     - none

Scale from the rows of HV
-------------------------

Extreme but legal jobs were worked through the rule that takes s_k from user k's rows of HV as
well as from its noise (interface specification, Number formats), on the user unit's
microprogram in the bit-exact arithmetic of the wide format. The bullet's properties hold, by
derivation and on drawn users: the range of the scaled noise, the flush bound of a part, the
bounds below the last term, s_k >= 0 under it, no saturated value of step 2 within the stated
range, and the saturated pivot. Under that rule a saturated part of HV gave s_k from the last
term whatever exponent it was read at, because h_k + 4 then exceeded the last term for every e_k.
The microprogram was also run, instruction by instruction, in a float64 emulation with the wide
format's flushing and saturation, on about 50,000 drawn and extreme users against an exact
rational reference. Rows U1 to U4 are the cases of the review, U5 and U6 those of the
emulation that the rows above do not already hold. The rule that came out of this review is the
one that U1 led to, with the last term floor((e_k + 100) / 2), and the program the one that U2
led to. Both changed again later (section Weight split and row bound).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - M = 4, K = 2, N = (1, 2), d = (1, 1), alpha = 1 and sigma^2 = 1 for both users, warm
       start, I = 1, R = 3, P = 8. H rows 0 to 2 are (0, 0, 2^60, 0), (0, 2^60, 2^60, 0) and
       (2^60, 0, 2^60, 0), and the warm V has the columns (0, 0, 0.7 2^-60, 0) and (0, 2, 0, 0).
       User 1's rows of HV hold its own layer at (2^61, 0) and user 0's layer at (0.7, 0.7), so
       s_1 = 63 from the last term and the scaled noise is 2^-126. Every product of the
       interfering parts is 0.49 2^-126 and flushes, so the scaled R'_1 is the scaled noise times
       I, where float64 holds 1.49 times it on the diagonal and 0.49 times it off the diagonal.
       T_1 is (1, 0) against (0.867, -0.285) in float64, r_1 is 122.0 against 121.59, and the
       emitted V lies 0.33 ||V_model||_F from the model's (column 1 is (0, 2, 0, 0) against
       (-0.59, 1.80, 0, 0)), with status OK. With s_k = floor(e_k / 2) the same job gives the
       float64 results. The loss starts once the square of the largest part exceeds about
       2^112 sigma_k^2 (scaled noise near 2^-120), because a product of two scaled parts
       flushes below 2^-126 whatever the scaled noise.
     - high
     - Keep the scaled noise at or above 2^-100, with the last term floor((e_k + 100) / 2). A
       product of two scaled parts then flushes only if it is below 2^-26 sigma_k^2, under the
       rounding of the noise itself. The last term then sets s_k only when the square of the
       largest part exceeds 2^92 sigma_k^2, s_k is then at least -13, and the values of step 2
       stay in range while W_k times the largest diagonal of R'_k is below 2^224 sigma_k^2. A
       pivot of the scaled R'_k then saturates only beyond that range. The bullet states the
       product bound. Adopted.
     - ``test_range_user.test_interference_near_noise_beside_strong_layer`` (this job) in both
       builds; ``test-user`` ``test_weak_row_beside_last_term`` and
       ``test_flushed_square_beside_last_term``; ``model-test`` ``test_user_shift_properties``
   * - U2
     - M = 4, K = 1, N = 1, d = 1, alpha = 1024, sigma^2 = 1, H row (1, 1, 1, 1), matched-filter
       start, P = 2^118, I = 1, R = 3. HV is 2^60, s_0 = 63 from the last term, the scaled noise
       is 2^-126 and W_0 = 2^120, inside the stated range. The lone form multiplies sqrt(alpha_0)
       = 32 by the leading row of its solve, 2^123, before the factor 1/sqrt(W_0), and the product
       saturates while T_0 = 32. T_0 reads as saturation with NUMERIC clear, G and B saturate,
       and the job ends with SEARCH_FAIL, MU0_INFEASIBLE and START_V, where float64 gives status
       OK, mu = 0 and WSR_1 = 122880. Within the stated range that row reaches about 2^125.5, so
       an alpha_k of 2^5 or more can saturate the product. With s_k = floor(e_k / 2) it would
       stay below 2^126.5.
     - medium
     - Fold sqrt(alpha_k) into the late factors of the lone form: multiply p_3 g_3 by
       sqrt(alpha_k) before it meets rsqrt(NUM), and form rsqrt(NUM) conj(sqrt(alpha_k) x_3) for
       the last entry and the cross term, so that no product holds sqrt(alpha_k) times a row of
       the solve. The program then has five instructions fewer, and its own count gives 161
       cycles for the lone form against 160. Adopted in part: sqrt(alpha_k) multiplies p_3 g_3
       before rsqrt(NUM) does, so the leading entries are sqrt(alpha_k / W_k) conj(u_q) as in the
       group form. The cross term and the last entry are unchanged (U5). The program has two
       instructions fewer, its own count stays at 160 cycles, and the tail is 246 cycles. Under
       the adopted rule the product of this job stays near 2^115. A weight above 2^28 where the
       row term set s_k still saturated it, until the weight split (section Weight split and row
       bound) took the root of the weight below one.
     - ``test-user`` ``test_lone_user_heavy_weight`` and ``test_lone_user_large_weight``;
       ``test_range_user.test_lone_form_weight_2_80_row_term``,
       ``test_lone_form_weight_1024`` and ``test_lone_form_weight_2_20_beside_two_streams`` in
       both builds
   * - U3
     - M = 4, K = 1, N = 1, d = 1, alpha = 2^64, sigma^2 = 1, H row (1, 1, 1, 1), matched-filter
       start, P = 2^94, I = 1. HV is 2^48 and W_0 = 2^96. The lone form forms D_0 as
       (sqrt(alpha_0) W_0) rsqrt(W_0), and sqrt(alpha_0) W_0 = 2^128 saturates while
       D_0 = 2^80. Every probe's Y then holds a saturated value, so every probe is infeasible and
       the job ends with SEARCH_FAIL, NUMERIC clear. alpha = 256 with W_0 = 2^124.5 fails the
       same way. The product does not depend on s_k.
     - low
     - Form D_0 as sqrt(alpha_k) (W_k rsqrt(W_k)), as the group form does. That costs a multiply
       after rsqrt(W_k), and the program's own count gives 166 cycles for the lone form against
       160, which the 250-cycle tail may not allow. Not changed at first. Changed later by the
       weight split (section Weight split and row bound): the cores take the root of
       alpha_k 4^-a_k, which lies in [1/2, 1), so the product stays below W_k, and D_k is held
       times 2^-a_k, at no cost in cycles.
     - ``test_range_user.test_lone_form_d_large_weight`` in both builds; ``test-user``
       ``test_lone_user_d_weight_split``
   * - U4
     - M = 4, K = 1, N = 1, d = 1, alpha = 2^-126, sigma^2 = 2^-40, warm start, P = 1, I = 1,
       R = 3. H row (2^56, 2^56, 0, 0) and the warm V (32767 2^-140, -32766 2^-140, 0, 0) give
       HV = 2^-84, so s_0 = -20. T_0 = 2^-107 is held as T_0 2^s_0 = 2^-127 and flushes, G is
       zero, the layer is absent and V_2 is zero with status OK, where float64 gives G of 2^-51
       and V_2 of power 2^-25. It needs s_k < 0 and alpha_k below 2^-90, and
       s_k = floor(e_k / 2) fails the same way.
     - low
     - Not changed at first. Changed later by the weight split (section Weight split and row
       bound): T_k is held as T_k 2^(s_k - a_k), here 2^-64.
     - ``test_range_user.test_small_weight_t_in_range`` in both builds; ``test-user``
       ``test_tiny_weight_t_in_range``
   * - U5
     - One user of N = 4 alone on a core, sigma^2 = 2^-126, alpha = 2^127, user 0's layer on
       row 0 at 2^-63 and on row 3 at 8, its own layer at 1 on row 3. The last term sets
       s_0 = -13, the lone form's cross term sqrt(alpha_0) bb_0 reaches 2^128 and saturates, and
       T_0 (near -2^123.5, in range) reads as saturation with NUMERIC clear. With
       s_k = floor(e_k / 2) the scaled R'_0 saturates instead, with NUMERIC.
     - low
     - Not changed at first. Changed later by the weight split (section Weight split and row
       bound): the cross term is formed with the root of alpha_k 4^-a_k, below one.
     - ``test_range_user.test_lone_form_cross_term_largest_weight`` in both builds;
       ``test-user`` ``test_lone_user_weight_2_127``
   * - U6
     - sigma^2 = 2^-126 and rows of HV near 2^54, so that the diagonal of R'_k lies near 2^109,
       inside the wide range, and 2^235 above the noise. The last term sets s_k = -13 and the
       scaled R'_k saturates, NUMERIC is set and the user's rate and column of V are zero. With
       s_k = 0 (no scaling) the unscaled R'_k would be factored, with products near the noise
       flushed.
     - low
     - Not changed at first. Changed later (section Weight split and row bound): the term
       h_k - 60 keeps every scaled part below 2^61 and the term floor((e_k + 126) / 2) keeps the
       scaled noise in range, so here s_k = -6 and the scaled R'_k lies near 2^121. A scaled
       pivot now saturates only where R'_k itself reaches the top of the wide range.
     - ``test_range_user.test_smallest_noise_in_scaled_range``,
       ``test_fixed_two_user_job_noise_2_235_below`` and
       ``test_noise_2_235_below_interference`` in both builds; ``test-user``
       ``test_interference_2_235_above_noise``;
       ``test_range_user.test_scaled_pivot_saturates_numeric`` and ``test-user``
       ``test_numeric_saturated_pivot`` with R'_k above the wide range

Weight split and row bound
--------------------------

Under the rule above, three kinds of legal job still lost a user while every quantity of the
specification's algorithm lay in the wide range: noise 2^235 below the interference (U6), a weight
of 2^-126 with T_k near 2^-107 (U4), and the lone form's D_k and cross term at large weights (U3,
U5). The change that followed adds the terms h_k - 60 and floor((e_k + 126) / 2) to the rule for
s_k, and splits the weight into alpha_k 4^-a_k in the cores and 2^a_k on the read ports
(interface specification, Number formats). It was reviewed from the requirements, the
specification and the user unit's microprogram. The program was run instruction by instruction in
float64 with the wide format's rounding, flushing and saturation after every operation, which
matched the bit-exact arithmetic model on 40,000 operands of each operation, against exact
rational references of R'_k, Z_k, W_k, T_k and D_k. About 33,200 users drawn over the whole
exponent range were run, short of the 50,000 planned, because the time set for the review ran
out. Every statement of the bullets held on every drawn user inside the stated range. The cases
of rows U1 to U6, Q1, Q8 and P1 to P3 come out as the specification states, except that U6 and
Q1 with several rows lose a pivot to rounding in float64 too, which sets NUMERIC by replacement.
Two statements of the draft were narrowed: the bound of the fourth term holds for finite parts
only, because a saturated part (h_k = 128) takes s_k from the fourth term wherever e_k is 10 or
more, and the bound on the held T_k and D_k holds within the stated range only. Rows S1 to S4 are
the faults that the review showed in the draft, which took the reduced weight in [1, 4).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A single-stream user of four rows alone on a core, sigma^2 = 2^-126, alpha = 1, rows 0
       to 2 of HV zero and row 3 holding its own layer at 2^61 and an interfering layer at
       2^63.3. The last term sets s = 0 and the last pivot of the scaled R'_k is 2^126.6. The
       lone form summed \|z_3\|^2 as \|x_3\|^2 g_3^2, and g_3^2 = 1/p_3 flushes, so W = 1 against
       1.0412, the rate is 0 against 0.0583 and D = 1 against 1.0204, with NUMERIC clear,
       inside the stated range.
     - medium
     - Sum \|z_3\|^2 from z_3 itself, which is ready as early. The lone form keeps its 160 cycles.
       Adopted.
     - ``test-user`` ``test_lone_user_last_pivot_above_2_126``
   * - S2
     - A two-stream user of two rows in a group, sigma^2 = 1, alpha = 1, HV rows (2^62, 2^62)
       and (0, 2^63) on its own layers, so W22 = 5 2^124. c = W21 / W22 was formed through
       1 / W22, which flushes, so c = 0, the rate is 250.32 against 250.00, D00 is 4.61e18
       against 4.12e18 and T row 0 points along (1, 0) instead of (0.894, -0.447), with NUMERIC
       clear. W_k lies beyond the stated range (below 2^125), but the specification has values
       beyond it saturate, not flush.
     - low
     - Form c as (W21 h22) h22 with h22 = rsqrt(W22). A group of two two-stream users takes 390
       cycles instead of 392, and a lone two-stream user, which runs the group order, 278
       instead of 276. Adopted.
     - ``test-user`` ``test_group_two_streams_w22_above_2_125``
   * - S3
     - A single-stream user alone on a core with alpha = 3 2^-126, sigma^2 = 1 and HV = 2^63.8,
       so W = 2^127.6. With the reduced weight in [1, 4) its root lies in [1, 2), and the lone
       form's product of that root and W_k saturates, so D_k reads as saturation (float64
       3.0157) with NUMERIC clear. The program before the split was right here, because its root
       was 2^-62.
     - low
     - Reduce the weight to [1/4, 1) instead (a_k = floor(f_k / 2) + 1), so that no product with
       its root exceeds the other factor. Adopted.
     - ``test-user`` ``test_lone_user_tiny_weight_w_2_127``
   * - S4
     - A value held below 2^-126 flushes where the quantity it stands for is in range. A user of
       one row with sigma^2 = 1, alpha = 2^127, its own part at 2^-60 and an interfering part at
       2^60: s = 50 and a = 64, so T_k = 2^-116.5 is held at 2^-130.5 and flushes. A user of two
       rows with alpha = 2^100 whose own part of 2^-80 flushes when scaled by 2^-50 loses
       Z_1 = 2^-80 and T = (0, 2^-30) the same way. Every such drawn user had an SINR near
       2^-200 or below. The program before the change lost both too.
     - low
     - Not changed. No power of two serves every weight, noise and SINR at once. The
       specification states that a value held below 2^-126 flushes, and the known issues list
       the case.
     - none

Accuracy reference
------------------

After release 1.0 the reference of the accuracy campaign was read again against the requirement
that the emitted V be compared with a float64 WMMSE run with the same start, iteration count and
rounds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The reference used a search of its own (a tangent bound from a minimum-norm solve at
       mu = 0, no 2^16 P rule) and ran the descriptor's iteration limit where the block had
       stopped early. At one or two rounds the bounds decide mu, so 20 of the 200 jobs missed by
       the difference between two searches, while the block matched the reference model on all
       200.
     - high
     - The reference is the algorithm of the interface specification in float64, with the same
       search rules, bounds and fallbacks, run for the iterations that produced the emitted V as
       the record gives them. The textbook form of the update is kept as an independent check at
       equal mu.
     - ``make accuracy``; ``test_float_run`` (each search rule of the reference, and
       ``test_textbook_equals_push_through``)

Jacobi engine
-------------

The plan of the Jacobi engine was reviewed before design work by working ordinary jobs, limits,
errors and the budgets through it. The rotation formula, the dependence of each pair on pairs
i - 1 and i + 1 of the step before, the M = 64 budget and the rotation chain were found
consistent. The rows JR-1 to JR-5 are that review's cases. The rows E1 to E4 were found while the
engine was designed and tested, and record where the specification departs from the plan or
leaves a plan target unmet. Top-level tests are named as module and test of ``dv/jev``, unit
tests by their make target and test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - JR-1
     - A job at M = 64, then one at M = 63 or 40 (or any job after a reset in mid-job). A load that
       writes only M elements of M columns leaves the pad column and elements M to 63 of every
       column holding the earlier job's data, which then enter every Gram sum, rotate and rank
       among the eigenvalues with no flag.
     - high
     - The load writes every slice that a sweep reads, zero past element M - 1, and the whole pad
       column for odd M. The lanes and the Gram sums mask elements at or above M, pad pairs are
       the identity, and the pad column is not ranked.
     - ``test_jev_top.test_size_sequence`` (M = 64, 63, 40 against the model);
       ``test_jev_top.test_reset_mid_sweep`` (a smaller job after a reset in mid-sweep);
       ``test-jrot`` ``test_masking``
   * - JR-2
     - At the last pair of every step two Grams of the next step complete in the same cycles, and
       at M = 2 the only pair of the next step is the same pair, whose columns leave the lanes
       together, so no column is ever held and the sequencer waits forever after the first pass.
     - high
     - The Gram path takes both completions at a step's last pair, and at M' = 2 takes both
       columns of the pair straight from the lanes.
     - ``test_jev_top.test_small_sizes`` (M = 2, 3, 4 with a cycle watchdog); ``test-jrot``
       ``test_small_sizes``; ``test-jrot-order`` ``test_order_every_size`` (every even M' from
       2 to 64); the bound checkers of ``ust_jseq`` and ``ust_jrot``
   * - JR-3
     - At M = 32 the chain from the issue of a pair to the issue of its dependent pair of the next
       step is about 88 cycles with a tree of wide adds in the Gram sums, so the job takes about
       23,200 cycles against 24,000, and every register added to the chain costs about 250.
     - medium
     - Each Gram sum is one fused dot product per lane group, and ``ust_jang`` forms c and s in
       37 cycles. The chain and its figures are in the microarchitecture.
     - ``perf-jev-32`` (``test_jev_perf.test_latency`` at M = 32 with its per-phase breakdown);
       ``perf-jev`` (M = 32 and 64); ``test-jrot`` ``test_step_period``
   * - JR-4
     - A rotation whose c^2 + \|s\|^2 is 3 ulp off in the same direction every time moves every
       sigma by about 2^-13.4 over the 504 rotations of a column at M = 64, beyond the accuracy
       bound, and recomputing the norms at the end does not help.
     - medium
     - c^2 + \|s\|^2 is within 2^-22 of one and its mean within 2^-25, by a final correction of
       (c, s) in ``ust_jang``, and c is exactly one when 4 \|gamma\|^2 < 2^-24 d^2.
     - ``test-jang`` ``test_random_rotations``, ``test_special_pairs`` and
       ``test_chained_rotations`` (10^4 rotations through the lane arithmetic)
   * - JR-5
     - The block-floating conversion of an eigenvector needs the column's exponent before its
       first mantissa, but the plan tracked the largest part during the scale pass, after the
       column had passed.
     - medium
     - The norm pass keeps each column's largest part, and ``ust_jout`` forms the exponent from
       that part times the rounded 1/sigma before the scale pass starts.
     - ``test_jev_top.test_vector_parts`` (largest part in the last element, and largest parts
       just below and just above a power of two)
   * - E1
     - The plan's eigenvector store wrote one beat of column exponents, but at 256 bits a beat
       holds 32 exponent bytes, and B_out can reach 64.
     - medium
     - The store writes two exponent beats when more than 32 columns are emitted, with strobes
       on bytes 0 to B_out - 1 only.
     - ``test_jev_top.test_size_sequence`` (B_max = 64 and 40)
   * - E2
     - The plan's accuracy campaign asks every job to converge within eight sweeps at
       tau = 2^-16. The threshold test is relative to the pair's own norms, so columns that hold
       only rounding noise (a rank-deficient R, or eigenvalues below the wide format's resolution
       at a 60 dB spread) keep meeting it, and the specification's algorithm in float64 ends 169
       of the 200 jobs NOT_CONVERGED after eight sweeps.
     - high
     - Open. No change of the convergence rule meets the target in the trials so far, so none
       is adopted. At the descriptor's largest limit, S = 15, the specification's rule meets every
       bound but convergence on 182 of the 200 jobs, in float64 and with the wide rounding alike
       (``JEV_SWEEPS=15 make accuracy-jev-model``). The 18 that still rotate have M from 33 to 64
       and spreads from 38 to 59 dB. Three further rules were tried in a copy of the model, in
       float64 and outside the test suite. A floor under the test relative to the largest column
       norm of the job (no rotation when \|gamma\| is below 2^-40 to 2^-24 of it) leaves the
       emitted vectors of small columns unorthogonalized (169 to 171 of 200 at S = 15, with 20 to
       28 orthonormality misses, and 38 eigenvalue misses at 2^-24; at S = 8, 47 to 95 of 200). A larger threshold
       (2^-12 or 2^-13 at S = 15) saves hardly a sweep (181 and 184 of 200, 11.2 sweeps on
       average against 11.4). Columns ranked by norm before each sweep converge more slowly (163
       of 200 at S = 15, 23 at S = 8). Two-sided cyclic rotations of R itself with the same
       relative test converge on 80 of 200 within eight sweeps and on all 200 within 12. The slow
       jobs are those of cyclic one-sided Jacobi on a
       rank-deficient or graded R, whose loaded A has many eigenvalues near the 16-bit
       quantization level, not of the arithmetic. Meeting the target needs another sweep budget
       or another algorithm (for example a preconditioning factorization of R, not tried), which
       is a change of the plan with a review of its own.
     - ``accuracy-jev-model`` (the model alone on the 200 covariances, ``JEV_SWEEPS`` for other
       limits); ``accuracy-jev``
   * - E3
     - The plan keeps the table of (c, s) in ``ust_jang``, indexed by pair.
     - low
     - ``ust_jang`` returns its results as a stream in request order, and ``ust_jseq`` keeps the
       table beside its issue logic, which is where the table is read.
     - the bound checker of ``ust_jseq`` (no pair issued before its rotation is in the table)
   * - E4
     - A check that compares the number of sweeps run with the model's, on an M = 2 pair with
       eigenvalues 1 and 0.001, fails either way by rounding: the small column is formed by
       cancellation, so its ratio in the second sweep is noise of the order of tau.
     - low
     - The testbench's margin of a pair adds 2^-18 times the ratio of the largest column norm to
       the pair's smaller one, and sweep counts are compared only where no pair of the model lies
       within its margin.
     - ``test_jev_top.test_rejects_then_good`` and every job of ``test_jev_check``
