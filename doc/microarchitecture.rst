Uster-WMMSE microarchitecture
=============================

The block is built from seven units around a shared memory. ``ust_ctl`` runs jobs as a sequence
of phases and grants each phase its memory regions. ``ust_dma`` moves descriptors, channels,
precoders and records over AXI. ``ust_mem`` holds the large matrices, banked so the lane array
reads a full slice per cycle. ``ust_mac`` is the lane array and runs every matrix product.
``ust_user`` turns the rows of HV into the per-user factors and the sum-rate. ``ust_pwr`` searches
the multiplier and drives ``ust_chol``, which solves the regularized systems.

::

  AXI4-Lite --> ust_ctl --(context, commands, done)--> every unit
                   |
                   +--> ust_dma <==> AXI4 master
                           | H and V rows, V columns, descriptor, record
                           v
  ust_user <--HV rows-- ust_mem <==operand and result ports==> ust_mac (lanes)
     | T, D, WSR                                                   ^  ^
     +------------------------------- T scalars ------------------+  |
                                        ust_pwr --probes--> ust_chol -+ X scalars

Conventions
-----------

Every module is Verilog-2005. Modules whose widths depend on the build include
``ust_build.vh`` (from ``rtl/build/large`` or ``rtl/build/small``, chosen by the file list),
``ust_fmt.vh``, ``ust_ops.vh`` and ``ust_regs.vh`` as needed, and declare their ports in the
non-ANSI style after the includes. Generic wrappers take parameters. Output ports are named
after the unit that drives them (``mac_done``, ``ctl_mac_start``), and pipeline registers carry
a stage suffix (``_s1``, ``_s2``). ``rst_n`` inside the block is the synchronized reset and resets
all control state asynchronously. Datapath registers are not reset.

A start input is a one-cycle pulse accepted only while the unit is idle. A done output is a
one-cycle pulse, and the result outputs that go with it hold their value until the next start.

A complex value is ``{imag, real}``, each part in the wide format, 64 bits in all. Lane ``j`` of a
vector bus occupies bits ``[64 j + 63 : 64 j]``.

Job context
-----------

``ust_ctl`` drives these outputs from the validated descriptor. They are stable from the first
command of a job to its completion.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``ctl_job_m``, ``ctl_job_k``, ``ctl_job_l``, ``ctl_job_n``
     - UST_DIM_W each
     - M, K, L, N
   * - ``ctl_job_p``, ``ctl_job_thr``
     - 32 each
     - P and the convergence threshold, wide
   * - ``ctl_job_iters``, ``ctl_job_rounds``
     - 4 each
     - I and R
   * - ``ctl_user_nrx``
     - 3 K_max
     - N_k at ``[3k+2:3k]``
   * - ``ctl_user_nstr``
     - 2 K_max
     - d_k at ``[2k+1:2k]``
   * - ``ctl_user_row0``, ``ctl_user_layer0``
     - UST_DIM_W K_max each
     - first row and first layer of user k
   * - ``ctl_user_alpha``, ``ctl_user_sigma2``
     - 32 K_max each
     - alpha_k and sigma_k^2, wide
   * - ``ctl_layer_user``
     - UST_USER_W L_max
     - user of layer l
   * - ``ctl_row_user``
     - UST_USER_W N_max
     - user of row r
   * - ``ctl_phase``
     - 4
     - current phase, ``UST_PH_*``

Memory ports
------------

``ust_mem`` has one port per client, all of the same form. The prefix ``X`` below stands for the
port name: ``dma_mem``, ``dma_memr``, ``mac_mema``, ``mac_mems``, ``mac_memw``, ``user_mem`` and
``chol_mem``. ``dma_mem`` carries the DMA's loads and ``dma_memr`` its V store reads.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``X_req``
     - 1
     - request this cycle
   * - ``X_we``
     - 1
     - write (only on ``dma_mem`` and ``mac_memw``)
   * - ``X_region``
     - 3
     - ``UST_RGN_H``, ``_V``, ``_G``, ``_GRAM`` or ``_HVS``
   * - ``X_buf``
     - 1
     - buffer of H or V, zero for the other regions
   * - ``X_col``
     - 1
     - 0 for a slice of a row, 1 for a slice of a column
   * - ``X_major``
     - UST_IDX_W
     - the row (row slice) or the column (column slice)
   * - ``X_minor``
     - UST_IDX_W
     - the first element of the slice, any value
   * - ``X_mask``
     - UST_LANES
     - lanes written
   * - ``X_wdata``
     - 64 UST_LANES
     - lane j is element ``minor + j``
   * - ``mem_X_rdata``
     - 64 UST_LANES
     - lane j is element ``minor + j``, valid UST_RD_LAT cycles after the request

A read returns fp24 regions widened exactly. A write to an fp24 region rounds to nearest even.
Lanes past the end of a region return unspecified data and write nothing. Read data holds between
reads. A write is seen by every read requested in a later cycle, and a read in the cycle of a
write to the same element returns the old value. Each region is owned by one client per phase.
Requests meet in one region only in these cases, which the memory's checker allows and flags
every other:

- ``ust_dma`` loads the H buffer that the compute does not use.
- SCALE and RESCALE read a V buffer through ``mac_mema`` while ``mac_memw`` rewrites it.
- GRAM reads G through ``mac_mema`` and ``mac_mems`` at once (G sits behind ``ust_ram_2r1w``).
- HV writes HVS through ``mac_memw`` while ``ust_user`` reads the rows already complete.

The banks of H, each over 4,096 bits, sit in SRAM macros behind ``ust_ram_1p``. The banks of the
other regions are smaller and sit in flops, behind ``ust_ram_2r1w`` for G and ``ust_ram_1r1w``
for the rest.

A request is mapped to bank coordinates in its own cycle. An H bank hands them to its macro,
which registers them. A flop bank registers its read address and selects the word after that
register, as the macro does. The address register is copied for every 16 data bits of the bank,
so that no address bit drives the select of a whole bank. Writes to the flop regions (V, G, GRAM
and HVS) first pass a write stage that registers the bank coordinates, bank enables and rotated
data, so a flop bank takes a write one cycle after its request. Because the flop bank selects
its word after the write of the same edge has landed, this delay is what gives a read the word
from before a write of its own cycle. H is written straight into its macros, which take a read
at the edge that ends its request cycle and so need no such delay.

.. list-table::
   :header-rows: 1

   * - cycle
     - read
     - write to a flop region
   * - 0 (request)
     - bank mapping, macro address or flop bank address register
     - bank mapping, rotation to banks, write stage register
   * - 1
     - word select, region select, rotation to lanes, fp24 widening, output register
     - fp24 narrowing (V and G), bank write
   * - 2
     - data on ``mem_X_rdata``
     -

Each H buffer is a ``ust_mem_region`` of its own with its own banks of ``ust_ram_1p`` and its own
macros, so the DMA's load of one buffer and the compute's reads of the other never share a macro.
A one-port bank serves the write when a write and a read ask in the same cycle, which would lose
the read. The memory's checker flags any cycle in which one H bank gets both.

.. list-table::
   :header-rows: 1

   * - region
     - shape
     - format
     - clients
   * - H, two buffers
     - N_max x M_max
     - fp24
     - dma write; mema row read (G, MF); mems column read (HV)
   * - V, two buffers
     - M_max x L_max
     - fp24
     - dma write; dmar column read; mema row read (HV) and column read (SCALE); memw column write
   * - G
     - L_max x M_max
     - fp24
     - memw row write; mema row read (VX) and column read (GRAM); mems column read (GRAM)
   * - GRAM
     - L_max x L_max
     - wide
     - memw row write; chol row read
   * - HVS
     - N_max x L_max
     - wide
     - memw row write; user row read

``ust_mem`` also tracks, for each V buffer and column, the largest biased exponent written to it
(``mem_vexp``, 8 bits per column, buffer 0 in the low half). ``ctl_mem_vexp_clear`` with
``ctl_mem_vexp_buf`` clears one buffer's trackers, and ``ust_ctl`` does so one cycle before every
op that rewrites a V buffer. A write in the cycle of a clear counts after it. The trackers show a
write four cycles after its request. They take their exponents from the write stage.

STORE_V samples the trackers two cycles after its start, so the last write to the stored buffer
must be requested at least two cycles before the start. The sequencer meets this with two cycles
to spare. ``mac_done`` comes at least two cycles after an op's last write request, and
``ctl_dma_wr_start`` of the STORE_V comes two cycles after the ``mac_done`` of the op that ends
the job. The top-level checker flags a write to the stored buffer from one cycle before the start
to the sample.

Lane array
----------

``ust_mac`` runs one op at a time, started by ``ctl_mac_start`` with ``ctl_mac_op``,
``ctl_mac_hbuf``, ``ctl_mac_vbuf`` and ``ctl_mac_scale``. ``ctl_mac_vbuf`` names the V buffer
that HV reads or that MF, VX, SCALE and RESCALE write. ``mac_done`` pulses after the op's last
write has been issued, and for MF, VX and SCALE after ``mac_pv`` is summed as well. ``mac_pv`` is
the power of the V written by MF, VX and SCALE, summed from the fp24 values as written, and keeps
its value through the other ops. It is 34 bits wide, in the extended format of the interface
specification ("Number formats"), because its squares and sums are rounded at that exponent range. RESCALE writes what SCALE writes but sums no
power, so it ends about 50 cycles earlier.
``mac_hv_rows`` counts the HV rows fully written to HVS since the HV op started, one cycle after
each row's last write, so a read that sees the count also sees the data.

.. list-table::
   :header-rows: 1

   * - op
     - result
     - scalar operand
     - vector operand
   * - HV
     - HVS[n, l] = sum over m of H[n, m] V[m, l]
     - H column slice (mems)
     - V row m (mema)
   * - G
     - G[l, m] = sum over q < N_k of T[l, q] H[row0_k + q, m], k = user of l
     - T (``user_t_data``)
     - H row slice (mema)
   * - GRAM
     - B[i, j] = sum over m of G[i, m] conj(G[j, m])
     - G column slice (mems)
     - G column m, conjugated (mema)
   * - VX
     - V[m, l] = sum over j < L of conj(G[j, m]) X[j, l]
     - X (``chol_x_data``)
     - G row slice, conjugated (mema)
   * - MF
     - V[m, l] = conj(H[row0_k + q, m]), layer l is stream q of user k
     - none
     - H row slice (mema)
   * - SCALE, RESCALE
     - V[m, l] = s V[m, l], s = ``ctl_mac_scale``
     - s
     - V column slice (mema)

Every dot product starts from +0 and adds its products in ascending order of the summation index,
one complex rounded product and one complex rounded add a term, so unit tests can predict the
result bit for bit. Each product takes the scalar as its first operand and the vector element,
conjugated where the table says, as its second. MF multiplies by the constant 1.0, which is
exact. Products span only m < M, n < N and l < L of the job.

Every lane registers its own copies of the controls that it reads each cycle: the first-term flag,
the valid, bank and slot of a result capture, and the operand family of the op. They hold the same
values as the pipeline tag and the sequencer register they copy. The capture and family copies must
stay separate registers in synthesis, because a single register that drives the whole array costs
hundreds of picoseconds of buffering in the large build. The first-term flag is left free to
synthesis, which built the adder behind it slower when its copies were held apart.

The four real multipliers of a lane are ``ust_fp_mul_split``, each with operand registers of its
own and a second register for the fraction of each operand, loaded in the same cycle and kept
apart in synthesis, so that a register bit feeds one 12 x 12 partial product rather than two.

The scalar ports ``mac_t_req``, ``mac_t_layer``, ``mac_t_col`` (to ``ust_user``) and ``mac_x_req``,
``mac_x_row``, ``mac_x_col`` (to ``ust_chol``) return ``user_t_data`` and ``chol_x_data`` UST_RD_LAT
cycles after the request. Layer, row and column indices are UST_LAYER_W bits wide and
``mac_t_col`` is 2 bits.

User unit
---------

``ctl_user_start`` with ``ctl_user_iter`` (1 to 8) is pulsed when the HV op of the iteration
starts. A front end of eight multiply-add lanes forms R' for two users at a time from the HV rows,
in separate sums over the even and the odd layers that the cores add, and two microprogrammed
cores, each with one complex multiplier, one complex adder, one rsqrt and one log2, finish groups
of four users in turn. The front end fills a group pair by pair and hands it to a free core. The
last group of an iteration is split over both cores when it holds exactly two users and both cores
are free, and the last pair holds one user when K is odd, so only the last two users can run alone.
A core that takes a single user with one stream runs a second copy of the program, ordered for
that user's latency rather than for throughput. ``ust_user`` takes user k as soon as
``mac_hv_rows`` covers its rows, reading them through ``user_mem``. It keeps T_k and D_k in its own registers, serves ``mac_t_*``
and ``chol_d_*`` reads, and pulses ``user_done`` with ``user_wsr``, ``user_guard_fail``,
``user_converged`` and ``user_numeric``. The guard and convergence flags are zero in iteration 1,
and convergence is never flagged with a zero threshold. A pivot of the scaled R' at or below zero is
replaced by the scaled sigma_k^2 as it leaves the core's adder, and a pivot that saturates is kept.
Either sets ``user_numeric``. Only the second to fourth pivots can be replaced, because the first is
always positive (interface specification, "Iteration i"), but all four are tested for saturation.
The first pivot is recognised as the sum written to register R00, which no other instruction writes.
The lone form forms NUM = p_3 W_k from the last pivot p_3 of the scaled R', so that rsqrt(NUM)
does not wait for rsqrt(p_3). Its sum carries column 1 in the program word, and a saturated result
of an add so marked also sets ``user_numeric``, because T_k is then lost (the interface
specification states where, in "Number formats"). The lone form sums W_k itself as
(1 + \|z_0\|^2 + \|z_1\|^2 + \|z_2\|^2) + \|z_3\|^2 from the scaled z_3, not from
\|x_3\|^2 g_3^2, because g_3^2 = 1/p_3 flushes where p_3 passes 2^126. The group form takes
c = W21 / W22 as (W21 h22) h22 with h22 = rsqrt(W22) for the same reason. The cores take the
square root of the weight from alpha_k 4^-a_k, which the core loads into register SQA with the
fraction of alpha_k and the biased exponent 125 or 126, whichever has the parity of alpha_k's own.
That root lies in [1/2, 1), so no product with it exceeds its other factor, and register ALPHA
keeps alpha_k for the weighted rate. T and D may be read from the ``user_done`` cycle on.
``ust_user`` first looks at ``mac_hv_rows`` two cycles after its start, by which time ``ust_mac``
has cleared the count.

A core issues at most one instruction a cycle, for one user of its group, and reads both operands
from that user's bank of the register file in the cycle of issue. Results are forwarded from a
unit's output in the cycle they are written back, and a scoreboard holds an instruction back while
one of its registers waits for a result. The program table is read a cycle ahead, at the address
that the program counter takes next. That address depends only on the current instruction and on
whether the group holds one-stream users, two-stream users or both, which is fixed while the
group runs, so the fetch never costs a cycle. The instruction is held decoded in registers (the
unit it issues to, the source of each operand as a register or a constant, and whether each
register is one of the shared ones in bank 0), so the register file read starts from registers.
The read data go to operand registers of each unit, and the complex product runs on four real
multipliers with operand registers of their own. The cross-product multipliers and the other units
load zero into their operand registers while the instruction is for another unit, so no register
drives the first stages of several units. Every multiplier of the cores and of the front-end lanes
is ``ust_fp_mul_split``, which gives the result of ``ust_fp_mul`` in the same UST_MUL_LAT cycles
but takes a second copy of the fraction of each operand (``a_cross`` and ``b_cross``). The first
registers form the outer partial products and the copies the cross products, so each register bit
feeds one 12 x 12 product instead of two. The copies always hold the same values as the registers
they copy, and synthesis merges equal registers, so every operand register of the multipliers
carries the keep attribute.

The HV row request on ``user_mem`` (``user_mem_req`` and ``user_mem_major``) is formed a cycle
ahead from the next row count and leaves from registers, because ``ust_mem`` decodes the row
straight into the banks of its staging region.

The power-of-two scaling of the interface specification ("Number formats") is applied in the front
end and on the T read port, and the cores never see an unscaled row or noise power. The front end
captures each row from ``mem_user_mem_rdata`` into the row buffers and the own-layer entries
unscaled. In the same cycle it takes the largest biased exponent among the real and imaginary parts
of the row's layers below L and keeps the larger of that and the user's register (H in the table
below). Layers from L up are masked, because their lanes hold stale data. A zero part has exponent 0
and adds nothing, and a saturated part has exponent 255 and counts as 2^128. The exponents are
compared four at a time, each with every other, so that three levels of one compare and a select
cover the 2 L_max parts and the register. In the cycle that ends the load, after the last row is
captured, both users' -s_k are formed from H and the exponent E of sigma_k^2. With c = ceil(E / 2)
the five terms of s_k are c - 64, H - 123, c - 14, H - 187 and c - 1. Each sets s_k in turn as H
rises past c + 59, c + 109, c + 173 and c + 186, so the shift is four compares of H and a select
of five differences.

.. list-table::
   :header-rows: 1

   * - register
     - width
     - contents
   * - ``acc_peak_a``, ``acc_peak_b``
     - 8
     - H, the largest biased exponent of the user's rows so far, cleared when the pair is
       selected
   * - ``acc_shift_a``, ``acc_shift_b``
     - 8, signed
     - -s_k of the pair's users, -113 to 63, written in the cycle that ends the load
   * - ``user_shift``
     - 8, signed, one entry a user
     - -s_k, written with ``acc_shift_a`` and ``acc_shift_b`` and read for T
   * - ``group_sigma2``
     - 32, one entry a context
     - sigma_k^2 from the selection of the pair, sigma_k^2 2^-2s_k from the first cycle of
       AC_ACC

The eight lanes scale their operands by 2^-s_k of their user (lanes 0, 1, 4 and 5 for the first
user, 2, 3, 6 and 7 for the second) between the row buffer read and the operand registers. In the
first cycle of AC_ACC the own-layer entries of both users are scaled in place, and the four
diagonal sums of each user (entries 0, 2, 5 and 9) and its noise power in ``group_sigma2`` are
written with sigma_k^2 2^-2s_k. That value lies in [2^-126, 4), so it never flushes. A lane reads
its sum UST_CMUL_LAT + 1 cycles after issue, so the diagonal is in place before the first product
reaches it. The scaled noise power is also the value that replaces a non-positive pivot. Every
scale uses the same exponent add, with +0 below the range and saturation above it.

On the read ports the factor is formed and registered in the request cycle, 2^(a_k - s_k) of the
layer's user for T from ``user_shift`` and a_k, and 2^(c + a_k) of the layer's user for D, where c is
``pwr_d_shift`` from ``ust_pwr`` (signed, 10 bits). a_k is taken from the exponent of the user's
entry of ``ctl_user_alpha``, which holds through the job. Both factors fit 10 bits signed for every
legal c. A sum that would carry past the 10 bits, which only a c near either end can cause, is held
at that end, where every part flushes or saturates as at the true factor. T is read in step 4 of
the iteration that wrote ``user_shift``, from ``user_done`` to the next ``ctl_user_start``, and the
front end rewrites ``user_shift`` only after a start. The search sets c, which is -floor(e_P / 2) of
the budget or the c_0 of a second run of probe 0, and may change it between reads. The exponent add
then lies between the storage's read register and ``user_t_data`` or ``user_d_data``. A result
exponent below 1 gives +0 and one above 254 saturates with the sign of the part, which matters for
D because c reaches about -64 and +320. No stage or cycle is added, so the
pace, the tail after the last HV pass and the read latency are those of the unscaled design.

.. list-table::
   :header-rows: 1

   * - read port
     - request
     - data, UST_RD_LAT cycles later
   * - T
     - ``mac_t_req``, ``mac_t_layer`` (l), ``mac_t_col`` (q)
     - ``user_t_data``: T[l, q], the entry of layer l on row row0_k + q, zero for q >= N_k
   * - D
     - ``chol_d_req``, ``chol_d_row`` (l), ``pwr_d_shift`` (c)
     - ``user_d_data``, 128 bits: D[l, layer0_k] 2^c in the low half and D[l, layer0_k + 1] 2^c
       in the high half, zero where D has no entry

Solver and search
-----------------

``ust_pwr`` starts a probe with ``pwr_chol_start``, ``pwr_chol_slot`` and ``pwr_chol_mu``, and
``ust_chol`` samples L from ``ctl_job_l`` in the same cycle. ``ust_chol`` loads A = B + mu I from
GRAM and D through ``chol_d_*``, factors, solves and pulses ``chol_done`` with these results. Up to
three probes run at once, each on its own pivot unit, scaler and norm accumulators, and share the
row units (two in the large build, one in the small build). One GRAM load serves every probe waiting
with the same L. Probes may finish in another order than they started, and done pulses are at least
two cycles apart. The job context must hold while probes are in flight.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``chol_ready``
     - 1
     - a probe start is accepted this cycle
   * - ``chol_done_slot``
     - 2
     - slot of the probe that finished
   * - ``chol_ynorm``, ``chol_xnorm``
     - 34 each
     - ||Y||_F^2 and ||X||_F^2, extended format
   * - ``chol_infeasible``
     - 1
     - a pivot failed its relative test, a value the probe wrote or landed saturated, or
       ||Y||_F^2 or ||X||_F^2 is 2^128 or more (above the largest finite wide value)
   * - ``chol_pivot_fail``
     - 1
     - a pivot failed its relative test
   * - ``chol_min_diag``
     - 32
     - smallest diagonal element of B over the present rows from 0 to the first failing row
   * - ``chol_trace``, ``chol_dnorm``
     - 34 each
     - tr(B) and ||D||_F^2 of the present rows, extended format
   * - ``chol_max_diag``
     - 32
     - the largest diagonal element of B over the present rows

``chol_infeasible`` covers the solver's part of the infeasibility rule of the interface
specification ("Multiplier search"). ``ust_pwr`` adds a norm or p whose magnitude is above the
largest finite wide value, whether or not ``chol_infeasible`` is set, and ||Y||_F^2 > 2^16 P.
When no pivot fails, ``chol_min_diag`` is the smallest diagonal element over all present rows,
and saturation when every row is absent. Absent layers (a zero diagonal of B) are solved as the
interface specification has them, so ``ust_pwr`` forms its bounds from these results with no
test of its own. The results hold from one ``chol_done`` to the next.

``pwr_x_slot`` names the incumbent, the slot holding the X of the probe at the bracket's upper
end, and no probe is ever started into it. Before an incumbent exists it names slot 3, which
neither probe 0 nor the first rounds use. At ``pwr_done`` it names the slot whose X the VX op
reads. ``ctl_pwr_start`` runs the search and ``pwr_done`` returns ``pwr_mu``,
``pwr_mu0_infeasible`` and ``pwr_search_fail``. The bound tr(B) (sqrt(p(0)/P) - 1) lowers
mu_hi only when it is positive.

The solver's norms arrive multiplied by 2^2c, with c = -floor(e_P / 2) for e_P the unbiased
exponent of P, because ``ust_user`` hands D to the solver multiplied by 2^c. The search therefore
works against P' = P 2^2c, which keeps the fraction of P and takes the exponent 0 or 1 (the parity
of e_P), so it lies in [1, 4). P' is registered at ``ctl_pwr_start`` and stands for P in every
operation and comparison of the search. Each quantity of the search is then the unscaled one times
a power of two, and mu, the bounds and every decision are those of the unscaled search, bit for
bit. The saturation rule applies to the norms and p as they arrive. 2^-c is registered at the same
time and lies between 2^-63 and 2^63. c itself leaves on ``pwr_d_shift`` (10 bits, two's
complement), registered at ``ctl_pwr_start`` so that it holds before probe 0 can read D, and
``ust_user`` multiplies D by 2^pwr_d_shift.

When probe 0 meets the budget with 0 < p(0) < 2^-64 P', probe 0 is started once more into slot 0 at
mu = 0, with ``pwr_d_shift`` set to c_0 = c - floor(e' / 2) for e' the unbiased exponent of the held
p(0). The search ends with mu = 0, or fails when that run is infeasible. In the cycle that sets c_0,
P' is replaced by P 2^2c_0, which can lie far outside the wide range and is held in the extended
format, and 2^-c_0 replaces 2^-c. 2^-c_0 can lie as far down as 2^-318, so below 2^-126 it is held
as two powers of two, split as f is, and a part below the wide range is +0. The check that follows
then uses c_0 wherever c appears below. The second run keeps the 2^16 P' of the first run for its
||Y||_F^2 test. Its ||Y||_F^2 is p(0) 2^2c_0, below 4, so the test passes against either bound.

``ctl_pwr_scale_start`` with ``ctl_pwr_scale_force`` takes the power p from ``mac_pv`` (34 bits,
extended format) and pulses ``pwr_scale_done`` with the results below. For a start check a pass
runs when p is positive and either the force input is set or p > P. The check that follows a
search is recognized by a flag, set when ``pwr_done`` comes without ``pwr_search_fail`` and cleared
when the next check ends or at reset. Its V was formed from X and carries 2^c. With the force
input set (mu > 0) the factor is f with the true P. Without it (mu = 0) the factor is 2^-c when
p <= P', which takes no arithmetic, and f otherwise, which then lies below 2^-c up to its rounding.
The pass runs when p is positive and the factor is not exactly one. The factor f = sqrt(P / p) is
formed as (P rsqrt(P)) rsqrt(p) at the extended range.

.. list-table::
   :header-rows: 1

   * - output
     - no pass
     - factor in the wide range
     - f below 2^-126, or 2^128 and above
   * - ``pwr_scale_run``
     - 0
     - 1
     - 1
   * - ``pwr_scale``
     - 1.0
     - f, or 2^-c
     - 2^e, e = half the unbiased exponent of f rounded toward zero
   * - ``pwr_scale_second``
     - 1.0
     - 1.0
     - f 2^-e
   * - ``pwr_scale_split``
     - 0
     - 0
     - 1

f lies between about 2^-197 and 2^190, so both factors of a split are wide values and the split
is exact.

The scalars of the search are held in the extended format. ||Y||_F^2, ||X||_F^2, ||D||_F^2, tr(B)
and p arrive in it, and P, mu and the diagonal of B are widened exactly. The evaluator and the
bound units take extended operands and give extended results, so p, the bounds and f never flush
or saturate, and the comparisons with P and 2^16 P are made at that range. Only mu_lo, mu_hi and
the factors are converted to wide. The conversion keeps the fraction, so it is exact inside the
wide range, gives +0 below it and saturation above it.

Every probe is evaluated on a multiplier and an adder of the evaluator's own. The evaluation of
p = ||Y||_F^2 - mu ||X||_F^2 starts in the cycle of ``chol_done`` and accepts one probe a cycle, and
its result is known UST_MUL_LAT + UST_ADD_LAT + 1 cycles (8) after the done pulse. The bounds and
the scale factor run as numbered operations on a second multiplier, adder and reciprocal square
root. An operation issues as soon as its operands are known, the lowest number first when two want
one unit, and the units keep several in flight.

.. list-table::
   :header-rows: 1

   * - operands known
     - operations
   * - ``ctl_pwr_start``
     - 2^16 P', rsqrt(P'), then 1/P'
   * - ``chol_done`` of probe 0
     - ||D||_F^2 / P' and its quarter, 1/||X_0||_F^2, 2^-13 max B_ii, the fallback lower bound
   * - p(0), when probe 0 is feasible and over budget
     - p(0)/P', its square root, tr(B) (sqrt(p(0)/P') - 1), (p(0) - P') / (2 ||X_0||_F^2)
   * - ``ctl_pwr_scale_start`` with a root to take
     - rsqrt(p) and rsqrt(P) together, then P rsqrt(P), then the product f, whose split adds no
       cycle

Each operation takes the operands, and rounds, that a serial evaluation in the order of the
interface specification would. The first round starts about 37 cycles after p(0). A round is
decided in the cycle after its last evaluation, from spans of the four brackets it can keep that
are formed while it runs, so the next round starts 10 cycles after the third probe of a round
leaves ``ust_chol``. The two lower quarter points are placed in one cycle. The upper one,
lo + floor(3 span / 4), is formed as lo + span / 2 + span / 4 plus a carry where both low bits of
the span are set, through a registered carry-save row, and its add lands in the round's first
cycle, two cycles before the third probe can start. The scale check takes about 26 cycles. ``pwr_done`` waits until no operation
is pending or in flight, because a mu = 0 finish can leave the bound operations of probe 0
running, and a command must never take a result of the one before.

Solver internals
~~~~~~~~~~~~~~~~

The solver runs a right-looking factorization with the forward substitution fused into it, then
a back substitution, on packed rows held in the probe's slot. Every elimination step is written
in the reciprocal form

   row_i <- row_i - q_k conj(a_ki) P_k,   q_k = 1 / d_k,

where P_k is row k after step k - 1, unscaled, d_k its diagonal and a_ki its entry in column i.
The product conj(a_ki) P_k does not depend on the pivot, so it is formed while the pivot unit
works on d_k, and q_k is applied last. The scaled row (the row of U and the row of Y) is made
beside the elimination and never holds it up.

Storage and row layout
^^^^^^^^^^^^^^^^^^^^^^

A slot holds L packed A rows of L_max + 1 complex lanes and L X rows of L_max lanes, each in a
1R1W RAM (``ust_ram_1r1w``), so a slot takes one read and one write per cycle in each of its two
arrays. Lanes past L are zero.

.. list-table::
   :header-rows: 1

   * - lanes of A row i
     - during forward elimination
     - after row i is scaled
   * - 0 to i
     - D[i, 0..i] reduced by the steps so far
     - Y[i, 0..i]
   * - i + 1
     - the diagonal A[i, i] reduced by the steps so far
     - u_ii = sqrt(d_i)
   * - i + 2 to L
     - A[i, i+1..L-1] reduced by the steps so far
     - u_i,i+1 to u_i,L-1

Column j of A sits in lane j + 1 of every row, so an update of row i by P_k is lane-aligned. A
step k update of row i changes lanes 0 to k and i + 1 to L. Lanes k + 1 to i hold Y entries
that step k does not touch. Each op therefore carries a lane mask. A forward op of step k on
row i gives its scale to lanes 0 to k and i + 1 to L, and a zero scale to lanes k + 1 to i and
the lanes past L, which pass c unchanged. A back op gives its scale to lanes 0 to L - 1.

X row k is first written with Y[k, 0..k] when S_k leaves the scaler. That write covers every
lane of the row, with +0 in lanes k + 1 to L_max - 1, so no lane left from an earlier probe in
the slot is read. X row i then holds z_i during back substitution and x_i at the end. The
incumbent slot is never written, and its X rows are read through ``mac_x_*`` while the other
slots run.

Pipelines
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - block
     - function
     - latency in cycles
   * - pivot unit (one a probe)
     - pivot test, with r = rsqrt and q = 1/ of d and of its threshold from two
       ``ust_fp_recip_rsqrt``, the test picking between them at the output
     - UST_RECIP_RSQRT_LAT = 7, the test beside the first stage
   * - row unit (shared)
     - complex product of multiplier and vector on every lane (``ust_cmul`` with the extended
       exponent), then c - s p on each real part (``ust_fp_fms`` with extended s and p), where
       s is the op's real scale and c the target row read from the slot
     - UST_CMUL_LAT + UST_FMS_LAT = 7 + 5 = 12 from entry to landing, one more from the grant
   * - scaler (one a probe)
     - real times every lane (``ust_fp_mul``), for S_k = r_k P_k forward and x_s = r_s z_s
       backward, after a register that copies its choice of vector register to every lane
     - UST_MUL_LAT + 1 = 4
   * - fetch (one a probe)
     - reads u_is for back substitution from A rows into an eight-entry queue
     - 2 from read to queue
   * - norm accumulators (one a probe)
     - sum of squared magnitudes in beats of four lanes, then a pairwise tree and an
       interleaved accumulator, all in the extended format (``ust_fp_mul`` and ``ust_fp_add``
       with the extended exponent), and tr(B) from the diagonal of B widened exactly a cycle
       after it arrives
     - about 33 cycles from the last row to the result

An op is granted to a row unit with its probe, kind, row and step. The grant is registered, and
the op enters the unit in the next cycle from fields that its probe latched at the grant, so no
arbitration sits in front of the multipliers. Its vector and multiplier are taken as it enters,
from the unit output when the row they come from lands in that cycle. The slot read of the
target row is requested UST_CMUL_LAT - 1 = 6 cycles after the op enters, and the slot RAM
returns it in the next cycle, with the product, at the fused multiply-subtract. The result lands
12 cycles after the op enters and is written to the slot in that cycle, except where the table
below says otherwise. A row unit takes one op a cycle and has no stall. ``ust_fp_fms`` rounds
c - s p once, with the rounding, flushing and saturation rules of the interface specification
applied to the exact result. A zero product gives c exactly. The product p and the scale s carry
the extended 10-bit exponent of the interface specification ("Number formats"), so
conj(a_ki) a_kj neither flushes nor saturates even where A spans the whole wide range. The pivot
unit gives q_k in that format, and r_s is widened exactly as it is loaded into a scale register.

The real scale s of an op is picked at the input of the fused multiply-subtract, 7 cycles after
the op enters:

.. list-table::
   :header-rows: 1

   * - op
     - vector
     - multiplier
     - scale
     - result
   * - forward step k, target i (k < i < L)
     - P_k
     - conj(a_ki), lane i + 1 of P_k
     - q_k
     - written to A row i, except for i = k + 1 (see below)
   * - back step s, target i (0 <= i < s)
     - z_s
     - u_is, from the fetch queue
     - r_s
     - written to X row i
   * - load of row i
     - none (the product is forced to +0)
     - none
     - none
     - B[i, :] packed with D[i, :], written to A row i

q_k comes from the probe's pivot unit: from its output in the cycle it appears, and afterwards
from the probe's q register of the parity of k, which that output loads. r_s comes from the
probe's r array, which keeps r_k of every pivot for the back substitution, through the scale
register of the parity of s. Each probe gives its two scales as they will stand in the next
cycle, and each row unit registers the picked one once a lane, so that the pivot unit's output
meets registers rather than every lane's multipliers. The load path
and its mu adder are described under Loads below.

Forward step and the pivot loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first op of step k (target k + 1) is the loop. Its result is row k + 1 after step k, which
is P_(k+1), and it is not written to the slot. It lands in one of the probe's two vector
registers, chosen by the parity of k + 1, and its diagonal goes to the pivot unit in the same
cycle. The loop from one landing to the next is 12 cycles. With t the cycle P_k lands:

.. list-table::
   :header-rows: 1

   * - cycle
     - pivot unit
     - row unit, first op of step k
     - scaler and the rest of the step
   * - t - 1
     -
     - granted, because the probe's tag pipeline shows that P_k lands in the next cycle
     -
   * - t
     - d_k = lane k + 1 of P_k is tested against its threshold and enters the first stage
     - enters, vector P_k and multiplier lane k + 2 taken from the landing row (from the
       vector register when the grant comes later)
     - P_k is held in its vector register, and the second op of step k (target k + 2) may be
       granted, then one op a cycle in ascending target order
   * - t + 6
     -
     - read of A row k + 1 requested
     -
   * - t + 7
     - r_k and q_k leave the pivot unit, q_k is loaded into the q register of parity k and
       r_k into the r array
     - product meets q_k and the row k + 1 data at the fused multiply-subtract
     - S_k = r_k P_k enters the scaler
   * - t + 11
     -
     -
     - S_k leaves the scaler and waits for a free write cycle to A row k and X row k (both all
       lanes, see Storage), and goes to the Y norm
   * - t + 12
     - d_(k+1) enters the first stage
     - P_(k+1) lands, which is cycle t of step k + 1
     -

These rules hold the loop together:

- The first op of step k + 1 is granted no earlier than the cycle before P_(k+1) lands, and
  only after every op of step k has been granted. When step k has more than 12 targets
  (L - 1 - k > 12) the step therefore takes L - 1 - k cycles instead of 12, because a probe
  takes one grant a cycle. d_(k+1) still enters the pivot unit when it lands, so q_(k+1) is
  early for that op.
- The two vector registers and the two q registers alternate by step. The registers of step k
  are next written by P_(k+2) and q_(k+2). P_(k+2) lands at least 12 cycles after the first
  op of step k + 1, which comes after every op of step k, so every op of step k has taken its
  vector and passed its scale pick by then, and the scaler took P_k at t + 7.
- Row k + 1, read by the first op of step k at t + 6, was last written by the second op of
  step k - 1 (entering at t - 11 or later, landing by t + 1 when granted on time). The
  scoreboard below holds the op back when that write is later.

The last pivot, k = L - 1, has no targets. Its S_(L-1) ends the forward pass, and its Y part
is z_(L-1), the first vector of the back substitution, taken from the scaler output.

Scoreboard
^^^^^^^^^^

Each probe keeps one scoreboard for its A rows and one for its X rows. An op reads its target
row 7 cycles after its grant and writes it 13 cycles after. A read in the cycle of a write to
the same row returns the old data, so an op on row i may be granted only 7 or more cycles after
the previous op on row i. Each row has a counter, loaded with 6 when an op on the row is
granted and counting down to zero, and an op on a row is granted only when its counter is zero.
Writes that do not come from a row unit land when the write port is free (the scaled pivot row,
x rows and load rows). They hold their row (hard) from the moment they are known until they are
written, and no op on a held row is granted. A row is busy while it is held or an op on it is in
flight. The GRAM load waits until the rows it is about to write are not busy in any probe it
serves.

In the forward pass op k on row i and op k + 1 on row i are granted about 11 cycles apart when
no probe stalls, so the counters cost nothing there. They hold back the second and later ops of
a step when the step before fell behind.

Interleaving and the row units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every cycle each row unit is granted to at most one probe, and each probe takes at most one
grant, because an op reads and writes only its own slot and a slot has one port of each kind.
Two ops of one probe granted in different cycles read in different cycles and write in
different cycles, because every op has the same offsets. Requests are ranked urgent first, then
in turn from a round-robin pointer that moves past each unit 0 grant. An op is urgent when it is
the first op of a step (forward or back). A first op is granted on unit 0 only, so that the row
it takes as it enters always comes from unit 0's output, with no unit select in front of the
multipliers. Because all three probes of a round may land P_0 in
the same cycle after a shared load, their first ops can collide, and the later ones are granted
a cycle or two late. The loop itself is never shortened or reordered by a collision, only
delayed.

A probe requests one op a cycle, the next op of its current step. It requests nothing while its
next target is held back by the scoreboard, while it waits for the landing of the next pivot
row, while its load runs, or while unit 0 is reserved for the load (below).

Loads
^^^^^

One load serves every probe that is waiting with the same L. Its L is that of the lowest-numbered
waiting probe. The load begins three cycles after the first start, or as soon as no probe is free,
so starts in the cycle of the first start and the two cycles after it join it. A later start, or one
with another L, waits for the next load, which begins once this one has issued its last row. Unit 0
is reserved from the cycle a load begins until it has issued its last row. No probe is granted unit
0 then, and the probes of the load are granted nothing on either unit. It reads GRAM rows 0 to L - 1
in order, one a cycle, and D through ``chol_d_*`` beside them. Each row enters unit 0 at its fused
multiply-subtract with the product forced to +0, so it passes unchanged, and every probe of the load
adds its own mu to the diagonal lane in a complex adder of its own, whose sum waits one cycle to
meet the 5-cycle fused multiply-subtract. A load row reaches unit 0's fused multiply-subtract 5
cycles sooner than an op granted in the same cycle, so a load row may go only when unit 0 had no
grant 5 cycles before, and no probe of the load is granted an op while the load runs. Row 0's
diagonal goes to the pivot unit of each probe of the load as d_0, and row 0 is P_0. The first op of
step 0 therefore waits for the end of the load, about L / 2 cycles after P_0 lands.

A GRAM row whose own diagonal B_ii has exponent field 0 belongs to an absent layer. The load
decodes this from the diagonal it already picks for tr(B) and packs the row as the identity row:
+0 in the Y lanes and the lanes past the diagonal, 1.0 on the diagonal lane, with no mu added
(``load_absent`` zeroes the adder's mu operand a cycle later). The probe's D norm takes +0 for
the row, and each probe of the load keeps the row in an absent mask (``chol_absent``). A forward
op whose target is absent enters the row unit with an all-zero lane mask (``chol_en_absent``),
so the row passes unchanged and stays the identity row, its pivot is 1 and its Y and X rows stay
zero. The entries of column i in the rows above an absent row i are not cleared at the load,
because row i arrives after them. They are used only by ops on target i, which pass their row
unchanged, and by back ops of step i, whose z_i is zero, so they never reach a pivot, Y, X or a
norm. For a Gram matrix each of them is at most sqrt(B_jj) times the norm of row i of G, whose
products all flush, so none saturates. A B driven at the unit's ports that is not a Gram matrix can put a
saturated u_ji there, and the saturation flag below then marks the probe infeasible.

Back substitution
^^^^^^^^^^^^^^^^^

X solves U X = Y with U = L_A^H upper triangular, one row step at a time from the bottom:

   x_s = r_s z_s,   z_i <- z_i - r_s u_is z_s for i < s,

with z_(L-1) = Y[L-1, :] and r_s = 1/u_ss already in the r array. Step s has s ops, on targets
s - 1 down to 0. Its first op (target s - 1) is granted in the cycle before z_s lands and enters
as it lands, with z_s taken from the landing row, and z_(s-1) lands 12 cycles later. For
s = L - 1 the op is granted once S_(L-1) has left the scaler, and z_(L-1) comes from its vector
register. In the cycle S_(L-1) leaves the scaler, its Y part is loaded into the vector register
of the parity of L - 1 as z_(L-1), and x_(L-1) = r_(L-1) z_(L-1) enters the scaler in the next
cycle. At L = 1 the probe has no forward or back ops and no fetch: P_0 goes through the pivot
unit, S_0 and then x_0 through the scaler, and the norms finish the probe. The step's vector is
held in the vector register of the parity of s, as in the forward pass. Every op of step s is
granted before the first op of step s - 1, so a step takes max(12, s) cycles. x_s = r_s z_s goes
through the scaler the cycle after z_s lands and goes to the X norm.

The first op of a back step is not written to the slot. Its result is the finished z_(s-1), which
lands in the vector register and becomes x_(s-1) in the scaler. Every other back op writes its
result to its X row. An x row that leaves the scaler waits in the probe's one x hold register and
is written when the X write port is free. Row unit results take the port first, then a waiting
scaled pivot row, then the x row. At most one x row waits, and the solver's checker asserts that
no x row leaves the scaler while another is held.

The fetch reads u_is for every op in issue order, from lane s + 1 of A row i, into an
eight-entry queue. It starts when r_(L-1) leaves the pivot unit, reads one row a cycle when the
A read port is free, and a back op is requested only while the queue holds its multiplier.
Forward ops never read the A array after the last pivot, so the fetch has the port to itself.

Norms, completion and results
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

||D||_F^2 is summed as the load delivers and tr(B) a cycle behind it, ||Y||_F^2 from each scaled
pivot row and ||X||_F^2 from each x row. A probe finishes when every x row is written, every sum has
drained and no write is pending. Finished probes retire one at a time through the result registers,
and each done pulse is followed by a quiet cycle.

``chol_infeasible`` is set when a pivot fails its test, when ||Y||_F^2 or ||X||_F^2 saturates,
or when the probe's saturation flag is set. The flag is sticky for the probe and cleared at its
start. Every A row and X row that the probe writes (load rows, row unit results, scaled pivot
rows, Y rows and x rows) and every row unit result that lands without a write (the first op of
each forward and back step) is checked for an exponent field of 255 on each real part. The
checks are registered lane by lane (``chol_sat_a``, ``chol_sat_x``, ``chol_sat_land``) and ORed
into the flag (``chol_sat_seen``) a cycle later, so they add no logic to the write ports or the
landing path, and a probe finishes only once the cycle after its last write has passed
(``chol_sat_pend``). Pivots are checked as lanes of their landing rows. A saturated reciprocal
comes only from a pivot that fails its test, which sets the pivot-fail flag. The probe runs to
its end in every case, so the interleave of the others is never disturbed.

Failed pivot
^^^^^^^^^^^^

The threshold of row k is 2^-14 A0[k], where A0[k] = B[k, k] + mu as loaded. It is formed by
lowering the exponent by 14, it is +0 when the exponent is 14 or less, and it is A0[k] itself
when A0[k] is saturated. A pivot fails when d_k is at or below the threshold in the order of
real values, which includes every d_k of zero or below. The threshold of the next row is formed
a cycle ahead from A0, so that a landing row meets only the compare. For row 0, d_0 = A0[0], and
the same test reduces to d_0 being zero, negative or saturated. The pivot unit evaluates d_k and
its threshold side by side, each in a ``ust_fp_recip_rsqrt`` of its own, and the registered test
picks the pair at the output. A failed pivot therefore takes r_k and q_k of the threshold, the
probe's pivot-fail flag is set, and elimination goes on with that r_k and q_k. A threshold of +0
gives r_k = q_k = saturation, which the flag already covers. ``chol_min_diag`` is the smallest
B[j, j] of the present rows from 0 to the first failing row, or of all present rows when none
fails. The diagonal array holds an absent row's B[j, j] as saturation, so the running minimum
passes over it.

Reset
^^^^^

``rst_n`` clears every probe, the load, the row units' valid bits, the scoreboards, the fetch
queues and the result registers asynchronously. Ops in flight are dropped, and the slot RAMs
keep whatever they held. ``chol_ready`` is high in the first cycle after reset, and a probe
started then loads every row of its slot before reading any, so no stale row is used. The reset
drops the job in flight, so ``ust_pwr`` returns to idle and starts no search until the next
job's command. The X rows of the former incumbent stay in their slot and are never read.

A start clears the probe's norm accumulators, pivot-fail flag, landing count, pending writes and
back substitution state, whatever an earlier probe left there. The running minimum and maximum
of the diagonal restart at the probe's row 0.

Timing structure
^^^^^^^^^^^^^^^^

Three paths set the clock of the solver: the grant loop from a probe's request through the
row unit arbiter back into the probe's scoreboards and fetch queue, the landing of a pivot row
into the pivot unit's tables, and the picked vector, multiplier and scale into the row units'
products. Each is kept to one cycle by the registers below, none of which moves an op, a write or
a done pulse by a cycle.

.. list-table::
   :header-rows: 1

   * - register
     - holds
     - taken
   * - ``chol_soon_target``, ``chol_fwd_wait_i``
     - the first target, k + 1, of the step whose pivot row P_k lands next
     - every cycle from the row two stages before the output of the fused multiply-subtract, so
       it holds k + 1 in the cycle before P_k lands, when the step's first op is granted. A
       request looks up the scoreboard bit of each candidate target before it picks one.
   * - ``chol_en_*`` (except ``chol_en_v``)
     - the op fields, with the vector select once a quarter lane
     - every cycle, so the grant drives only ``chol_en_v``, and every use is qualified by the
       valid bits
   * - ``chol_out_diag_hot``, ``chol_out_load_bit``
     - the diagonal lane of the landing row and the pick of a load's diagonal
     - a stage ahead of the landing, so the unit output reaches the tables through an AND-OR
       select
   * - ``chol_en_back_byte``, ``chol_en_fresh_byte``, ``chol_en_vsel_byte``,
       ``chol_en_lane_byte``
     - the source of the op's multiplier (fetch queue, landing row or one of the two vector
       registers) and its lane, one-hot
     - with the op fields, once a byte of the multiplier. The lane is picked from the landing
       row and from both vector registers side by side, apart from the vector select.
   * - ``unit_pick_lane``, ``unit_pick_mult``
     - the probe of the op entering a row unit, one-hot
     - at the grant, once a half lane for the vector and once a lane for the multiplier
   * - ``unit_scale_sel``
     - the pick of the scale by probe and parity, one-hot
     - two stages ahead of the fused multiply-subtract, once for each group of four lanes
   * - ``unit_scale_lane``
     - the picked scale, or zero for a lane left alone or a load
     - a stage ahead of the fused multiply-subtract, once a lane, from the scales as they will
       stand in the next cycle (the q register's next value, or the next output of the
       evaluator that the pivot test picks)
   * - ``unit_load_lane``
     - the load flag
     - a stage ahead of the fused multiply-subtract, once a lane
   * - ``load_diag_sel_q2``, ``chol_bd_*``
     - the lane of B_ii in the GRAM row, and B_ii with its row
     - the lane a cycle ahead, and B_ii a cycle after the row arrives, for tr(B), the running
       maximum and the diagonal array
   * - ``chol_piv_bdiag``
     - B_kk of the row leaving the pivot unit
     - a cycle ahead, for the running minimum, from a diagonal array that the probe's load
       wrote long before
   * - ``chol_sat_a``, ``chol_sat_x``, ``chol_sat_land``
     - the saturation check of each real part of a written or landing row
     - in the cycle of the write or landing, ORed into ``chol_sat_seen`` in the next
   * - ``chol_en_absent``
     - the op's target is an absent row
     - with the op fields, so the lane mask gains one AND behind a register

The arbiter forms both grants as one-hot masks of the three probes, with urgency and the
round-robin pointer decoded flat. Each lane of a row unit picks its own multiplier and
conjugation, because the multiplier feeds the products of every lane, and a second copy of the
multiplier, from source registers of its own in the probe and picked by the lane's vector picks,
feeds the two cross products of ``ust_cmul`` (``b_cross``). Fields taken in a cycle
without a grant, and operands picked for a unit without an op, reach no write and no result.
Inside ``ust_fp_fms`` the product window is stored inverted for a subtraction, and the order of
the two windows is compared apart from the adders, so the third stage adds without waiting on
the signs or on a carry out.

Cycle budget
^^^^^^^^^^^^

A lone probe at L = 16, counted from ``pwr_chol_start`` to ``chol_done``:

.. list-table::
   :header-rows: 1

   * - part
     - cycles
   * - load gather, GRAM read and mu add, to the landing of P_0
     - 12
   * - end of the load, before the first op of step 0
     - 8
   * - 15 pivot loops: steps 0 to 2 take 15, 14 and 13 (one grant a cycle), the other 12 take 12
     - 186
   * - last pivot through the pivot unit and the scaler
     - 11
   * - 15 back steps to the landing of z_0: step s has s ops, so steps 15, 14 and 13 take 15,
       14 and 13 cycles and the other 12 take 12, plus one cycle for the first multiplier behind
       z_15
     - 187
   * - x_0 through the scaler
     - 5
   * - X norm drain and retire
     - 33
   * - total
     - about 440 (445 measured)

At L = 8 every step has at most 12 ops, so the probe takes 12 + 2 + 7 x 12 + 11 + 13 + 6 x 12
+ 5 + 31, about 230 cycles (233 measured). The small build has one row unit and the same lone
figures.

A round of three probes at L = 16 starts them in three successive cycles and shares one load.
The two row units then carry 3 x 240 = 720 ops. While the steps are long (forward steps 0 to 6
and back steps 15 to 9, each with 9 or more ops) the three probes ask for more than two ops a
cycle. Those 14 steps carry 3 x 168 = 504 ops on two units, so they stretch from about 180
to about 252 cycles in all. The round is therefore about 440 + 2 + 72, about 515 cycles (520
measured). At L = 8 with one row unit the three probes carry 3 x 56 = 168 ops against about
170 cycles of steps, and the round takes 265 to 267 cycles by this schedule. The small build's
round test and its shared-load test each measure 269 cycles for starts in three successive
cycles. The estimates follow from the rules above, and the measured figures come from the solver's
unit test.

DMA
---

``ust_dma`` has a read stream and a write stream, each with a command port of its own. The read
stream runs DESC, LOAD_H and LOAD_V, the write stream STORE_V and RECORD, and the two run at the
same time. The read stream is ``ust_dma_load`` and the write stream ``ust_dma_store``, and
``ust_dma`` joins them to the AXI port and drives its fixed attributes. A stream runs one command
at a time and samples every input of its port at the start.

.. list-table::
   :header-rows: 1

   * - read port
     - write port
     - meaning
   * - ``ctl_dma_rd_start``
     - ``ctl_dma_wr_start``
     - start a command, one cycle
   * - ``ctl_dma_rd_cmd``
     - ``ctl_dma_wr_cmd``
     - ``UST_DCMD_*``, DESC, LOAD_H or LOAD_V on the read port, STORE_V or RECORD on the write port
   * - ``ctl_dma_rd_addr``
     - ``ctl_dma_wr_addr``
     - memory address, bits [5:0] ignored
   * - ``ctl_dma_rd_buf``
     - ``ctl_dma_wr_buf``
     - H or V buffer loaded or stored
   * - ``ctl_dma_rd_rows``, ``ctl_dma_rd_cols``
     - ``ctl_dma_wr_rows``, ``ctl_dma_wr_cols``
     - matrix size, N x M for H and L x M for V
   * - 
     - ``ctl_dma_record``
     - the 16 record words of RECORD
   * - ``dma_rd_done``
     - ``dma_wr_done``
     - end of the command, one cycle
   * - ``dma_rd_err``
     - ``dma_wr_err``
     - an error response was seen, valid with done and held until the next start

Because the inputs are sampled at the start, a LOAD_H may belong to the job ahead while the
context describes the running one. A command with an error still runs to the end of its bursts and
drains every response, so the next command of its stream starts clean. Each stream has its own
burst generator and keeps up to 8 bursts outstanding. A DESC command streams the 80 descriptor
words as ``dma_desc_valid``, ``dma_desc_word`` and ``dma_desc_data``. LOAD_H and LOAD_V convert the
block-floating elements to fp24 and write them through ``dma_mem``. STORE_V reads V columns
through ``dma_memr``, takes the column exponents from ``mem_vexp`` two cycles after its start and
writes the layout of the interface specification, the exponent bytes as one burst of their own.
RECORD writes the 16 words of ``ctl_dma_record``. W beats may run ahead of their AW, by at most
eight bursts ahead of the B responses.

The streams share nothing but the clock and reset. A load writes ``ust_mem`` through ``dma_mem``
and a store reads it through ``dma_memr``, so neither stalls the other and R beats are never held
back by writes or W beats by reads. The two ports never meet in one region. While a store reads
the emitted V buffer of the running job, the only read that can run is the job ahead's DESC or
LOAD_H, and LOAD_H writes the idle H buffer. A LOAD_V is issued only by the running job before it
computes, so it never overlaps that job's store, and the next job's LOAD_V waits until the running
job has retired.

Job sequence
------------

``ust_ctl`` runs each job through these phases. An error ends the job as the interface
specification says. While a job computes, a second state machine fetches the next descriptor,
validates it into a second context and, for a good job, loads its H into the other H buffer, so
at most one job is ahead. A job ahead that is rejected or fails its reads waits with its status.
The job ahead is in flight for ``CTRL.ENABLE`` and ``STATUS.busy``, and a reset drops it.

1. DESC, then validation. A rejected job goes to RECORD (or straight to retirement).
2. LOAD_H into its H buffer, by the fetch. For a warm start, LOAD_V into V buffer 0 once the job
   runs.
3. START. Matched filter: MF into buffer 0. Warm start: SCALE with s = 1 to measure the power.
   Then the scale check (force for the matched filter) and RESCALE if it asks for one.
4. For i = 1 to I: HV with ``ust_user`` in parallel, then the guard and convergence tests, then
   G, GRAM, the search, VX into the other V buffer, the scale check (force when mu > 0) and
   RESCALE if it asks for one.
5. STORE_V of the emitted buffer, RECORD, and after the last write response the completion.

The scale check is the state ST_SCHK, which starts ``ust_pwr`` and waits for ``pwr_scale_done``.
A pass clears the V trackers, starts RESCALE in ST_SCL_CLR and waits in ST_SCL for ``mac_done``.
When ``pwr_scale_split`` came with the check, ST_SCL clears the trackers again and runs a second
pass over the same buffer with ``pwr_scale_second``, which the sequencer holds from the check.
The scale ends after the last pass, so a split adds one pass and one tracker clear, and a check
without a split takes the cycles of a single pass.

Every job passes through the fetch, and a job ahead is handed over only after its DESC,
validation and LOAD_H have ended (or after the error or rejection that ended them). DMA commands
are issued on two streams. Reads (DESC and LOAD_H of the job ahead, LOAD_V of the running job)
share the read port, one command at a time. The running job has a reads-done flag, cleared at the
hand-over and set when its LOAD_V ends, when it needs no LOAD_V (cold start) or when it will make
no read (rejected, or its DESC or LOAD_H failed). The fetch issues only while no job runs or that
flag is set, so the next job's reads never come between the running job's reads. Writes (STORE_V
and RECORD) belong to the running job alone and use the write port. A command in progress is never
pre-empted. The sequencer keeps these rules:

- A job's reads run in the order DESC, LOAD_H, LOAD_V, and all of them end before its first
  write and before the first read of the next job.
- The fetch of a job starts only after the job before it has been handed over, which is after
  every write of the job two places before has ended. A LOAD_V is issued only after every write
  of every earlier job has ended.
- RECORD starts after STORE_V has ended, which is after its last B response, and the completion is
  pushed after RECORD has ended.
- Reads of the job ahead and writes of the running job are not ordered against each other. A
  store or record write of the running job proceeds while a DESC or LOAD_H of the job ahead is in
  flight.

Arithmetic library
------------------

The units build their datapaths from these modules in ``rtl/lib``. The pipelined ones have no
enable and no reset, and their latency is fixed. The rules of the interface specification's
number formats hold for every one of them.

.. list-table::
   :header-rows: 1

   * - module
     - ports
     - function
     - latency
   * - ``ust_fp_add``
     - ``clk``, ``a`` [31:0], ``b`` [31:0], ``y`` [31:0]
     - wide a + b
     - UST_ADD_LAT
   * - ``ust_fp_mul``
     - ``clk``, ``a``, ``b``, ``y``
     - a b, 24 x 24 mantissa product. ``IN_EXP_W`` and ``OUT_EXP_W`` set the exponent width of
       the operands and of the result (8, or UST_XEXP_W for the extended format).
     - UST_MUL_LAT
   * - ``ust_fp_mul_split``
     - ``clk``, ``a`` [31:0], ``a_cross`` [22:0], ``b`` [31:0], ``b_cross`` [22:0], ``y`` [31:0]
     - a b as ``ust_fp_mul`` at 8-bit exponents, with the cross partial products taken from
       ``a_cross`` and ``b_cross``, which must equal the fractions of ``a`` and ``b``
     - UST_MUL_LAT
   * - ``ust_cadd``
     - ``clk``, ``a`` [63:0], ``b`` [63:0], ``y`` [63:0]
     - complex a + b
     - UST_ADD_LAT
   * - ``ust_cmul``
     - ``clk``, ``a`` [63:0], ``b`` [63:0], ``b_cross`` [63:0], ``conj_b``, ``y`` [63:0]
     - complex a b, or a conj(b) when ``conj_b`` is set with the operands. The cross products
       take b from ``b_cross``, which must equal ``b``.
     - UST_CMUL_LAT
   * - ``ust_fp_rsqrt``
     - ``clk``, ``a``, ``y``
     - 1/sqrt(a) within 2 ulp, in the format of a (``EXP_W`` 8, or UST_XEXP_W)
     - UST_RSQRT_LAT
   * - ``ust_fp_recip_rsqrt``
     - ``clk``, ``a``, ``r``, ``q``, ``q_next``
     - r = 1/sqrt(a) within 2 ulp and q = 1/a within 1 ulp, with the rsqrt rules for zero,
       negative and saturated a (q follows r). ``q_next`` is the value q takes at the next edge.
     - UST_RECIP_RSQRT_LAT
   * - ``ust_fp_fms``
     - ``clk``, ``c``, ``a``, ``b``, ``y``
     - wide c - a b, rounded once
     - UST_FMS_LAT
   * - ``ust_fp_log2``
     - ``clk``, ``a``, ``y``
     - log2(a) within 2^-20 plus one ulp
     - UST_LOG2_LAT
   * - ``ust_fp_narrow``
     - ``a`` [31:0], ``y`` [23:0]
     - wide to fp24, nearest even
     - 0
   * - ``ust_fp_widen``
     - ``a`` [23:0], ``y`` [31:0]
     - fp24 to wide, exact
     - 0
   * - ``ust_bf_to_fp``
     - ``mant`` [15:0], ``exp`` [7:0], ``y`` [23:0]
     - mant x 2^(exp - 15) to fp24
     - 0
   * - ``ust_fp_to_bf``
     - ``a`` [31:0], ``exp`` [7:0], ``mant`` [15:0]
     - nearest even of a x 2^(15 - exp), saturated to 16 bits
     - 0

Wrappers
--------

RAMs and the reset synchronizer sit behind these wrappers in ``rtl/ram``. A RAM wrapper maps an
array over 4,096 bits to an ASAP7 macro (``fakeram7_*`` one-port, ``fakeregfile_*`` 1R1W) and a
smaller one to flops. Read data is registered, one cycle after the read. With ``ADDR_REG`` set to 1,
a flop array registers the read address instead, in one copy for every 16 data bits, and selects the
word after it. The data then follow a later write to that word, and a read in the cycle of a write
to the same address returns the new data. ``ust_ram_1r1w`` refuses ``ADDR_REG`` on an array that
needs a macro.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
   * - ``ust_ram_1p``
     - ``DEPTH``, ``WIDTH``
     - ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
   * - ``ust_ram_1r1w``
     - ``DEPTH``, ``WIDTH``, ``ADDR_REG``
     - ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``
   * - ``ust_ram_2r1w``
     - ``DEPTH``, ``WIDTH``, ``ADDR_REG``
     - ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd0_en``, ``rd0_addr``, ``rd0_data``, and the
       same for ``rd1``, flops only
   * - ``ust_sync_rst``
     - 
     - ``clk``, ``rst_in_n``, ``rst_out_n``: asserted asynchronously, released after two edges

Without ``ADDR_REG``, a read of ``ust_ram_1r1w`` in the cycle of a write to the same address
returns the old data.

Jacobi engine
-------------

The engine ``ust_jev`` has eight units. ``ust_jctl`` runs the job, ``ust_jdma`` moves every byte
between memory and the engine, and the sweep core (``ust_jseq``, ``ust_jmem``, ``ust_jrot``,
``ust_jang``) rotates the columns of A in place. ``ust_jout`` ranks the final columns and applies
the beam rule. The engine shares the precoder's arithmetic library (``rtl/lib``), RAM wrappers
and reset synchronizer (``rtl/ram``) and its formats (``ust_fmt.vh``). Its own constants are in
``ust_jev.vh``, and its file list is ``rtl/ust_jev.f``.

::

  AXI4-Lite --> ust_jctl --(job, commands, done)--> every unit
                   |
                   +--> ust_jdma <==> AXI4 master
                           | slices in (load)           ^ eigenvector slices, eigenvalues, record
                           v                            |
  ust_jseq --reads--> ust_jmem ==slices==> ust_jrot (16 lanes, Gram) --alpha, beta, gamma--> ust_jang
     ^                   ^                     |  ^                                            |
     |                   +------ writes -------+  +------------------- c, s -------------------+
     +-- order, 1/sigma -- ust_jout <-- norms, largest parts, sigma, 1/sigma

Job sequence
~~~~~~~~~~~~

``ust_jctl`` takes an entry when ``ENABLE`` is set, the queue is not empty and no job is in
flight, and issues the DMA commands and the core run in this order: descriptor read, validation,
R load, core run, eigenvector store, eigenvalue store, record write, completion. Each step starts
after the one before reports done. The core run covers the first Gram pass, the sweeps, the norm
pass and the ranking, and ends when ``ust_jout`` reports done. The eigenvector store pulls the
scale pass from the core.

Unit interfaces
~~~~~~~~~~~~~~~

Every signal below is driven by the unit whose prefix it carries. Pulses are one cycle wide. Job
fields (``jctl_job_*``) are stable from the cycle before the first command of a job to the
completion. Complex values are a real part in the low half and an imaginary part in the high
half. A slice is 32 complex wide elements, element e in bits [64e+63:64e].

Commands of ``ust_jctl`` to ``ust_jdma``:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``jctl_cmd_valid``, ``jdma_cmd_ready``
     - 1
     - command handshake; one command at a time
   * - ``jctl_cmd_op``
     - 3
     - ``UST_JCMD_DESC``, ``_LOAD``, ``_VEC``, ``_VAL`` or ``_REC``
   * - ``jctl_cmd_addr``
     - 32
     - the command's address (descriptor, R, eigenvector, eigenvalue or record)
   * - ``jctl_job_m``, ``jctl_job_bout``
     - 7
     - M, and B_out for the eigenvector store (from ``ust_jout``)
   * - ``jctl_rec_data``
     - 512
     - the record, word w in bits [32w+31:32w], for ``_REC``
   * - ``jdma_cmd_done``, ``jdma_cmd_err``
     - 1
     - the command has ended, with every R beat or B response in; ``err`` with ``done`` when a
       response was SLVERR or DECERR
   * - ``jdma_desc_data``
     - 512
     - the descriptor, valid from ``done`` of ``_DESC`` to the next command
   * - ``jdma_load_emax``, ``jdma_load_not_psd``
     - 8, 1
     - e_max and the negative-diagonal flag, valid from ``done`` of ``_LOAD``

Column store writes by the load (``ust_jdma`` to ``ust_jmem``): ``jdma_mem_we``,
``jdma_mem_addr`` (7 bits, 2 x column + slice) and ``jdma_mem_data`` (one slice). The load writes
slices 0 to ceil(M/32) - 1 of columns 0 to M' - 1, with zeros past element M - 1 and the whole pad
column for odd M, and nothing else.

Core run (``ust_jctl`` to ``ust_jseq``, ``ust_jang``, ``ust_jout``):

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``jctl_run_start``
     - 1
     - pulse: start the first Gram pass of a loaded job
   * - ``jctl_job_sweeps``, ``jctl_job_tau``, ``jctl_job_bmax``, ``jctl_job_frac``
     - 4, 32, 7, 32
     - S, tau, B_max and f
   * - ``jseq_sweeps_run``, ``jseq_rotations``, ``jseq_ratio``, ``jseq_converged``
     - 4, 11, 32, 1
     - record fields of the last sweep run, valid from ``jout_done``
   * - ``jout_done``
     - 1
     - pulse: ranking and beam rule complete, every ``jout_*`` result valid until the next run
   * - ``jout_bout``, ``jout_fraction``, ``jout_rank_deficient``
     - 7, 32, 1
     - B_out, record word 7, RANK_DEFICIENT
   * - ``jout_eig``
     - 2048
     - the M eigenvalues in rank order, rank i in bits [32i+31:32i], zero past M - 1
   * - ``jout_vexp``
     - 512
     - the exponent bytes of the B_out emitted columns in rank order, zero past B_out - 1

Eigenvector stream (core to ``ust_jdma``): ``jdma_vec_start`` (pulse, after the header beat is
formed from ``jout_vexp``) starts the scale pass. The core sends the ceil(M/32) slices of each
emitted column in rank order as ``jrot_vec_valid`` with ``jrot_vec_data`` (one slice, zeros past
M - 1). It may have at most ``UST_JEV_VEC_CREDITS`` slices sent and not yet returned by a
``jdma_vec_credit`` pulse, and it starts with all credits.

Rotation requests (``ust_jrot`` to ``ust_jang``), at most one a cycle, never refused:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``jrot_gram_valid``
     - 1
     - a pair's Gram entries are complete
   * - ``jrot_gram_pair``
     - 5
     - the pair's index i in its step
   * - ``jrot_gram_pad``
     - 1
     - the pair holds the pad column: the result is the identity and is not counted. The
       requests made during the first Gram pass are ordinary requests for the pairs of the first
       step; only the rotations that pass applies are the identity
   * - ``jrot_gram_alpha``, ``jrot_gram_beta``, ``jrot_gram_gamma``
     - 32, 32, 64
     - alpha, beta and gamma
   * - ``jang_rot_valid``, ``jang_rot_pair``
     - 1, 5
     - the result of one request, in request order
   * - ``jang_rot_apply``
     - 1
     - the threshold test passed and the pair is not a pad pair
   * - ``jang_rot_c``, ``jang_rot_s``
     - 32, 64
     - c and s, exactly one and zero when ``apply`` is low
   * - ``jang_rot_ratio``
     - 32
     - \|gamma\| / sqrt(alpha beta), zero for a pad pair or when alpha or beta is zero

Norm pass (``ust_jrot`` to ``ust_jang`` and ``ust_jout``, one column a cycle at most):
``jrot_norm_valid``, ``jrot_norm_col`` (6), ``jrot_norm_alpha`` (32) and ``jrot_norm_maxpart``
(32, the largest magnitude among the parts of the column, as a non-negative wide value).
``ust_jang`` answers in request order with ``jang_sig_valid``, ``jang_sig_col``,
``jang_sig_sigma`` and ``jang_sig_inv`` (sigma and 1/sigma, both +0 when alpha is zero). A
rotation request and a norm request never come in the same cycle. ``jseq_rank_start`` (pulse)
tells ``ust_jout`` that every sigma of columns 0 to M - 1 has arrived.

Scale pass (``ust_jout`` to the core): ``jout_order`` (384 bits, the column index of rank r in
bits [6r+5:6r]) and ``jout_inv`` (2048 bits, the 1/sigma of rank r in bits [32r+31:32r]).

Column store ports (``ust_jmem``): one slice written a cycle (from ``ust_jdma`` during the load,
from ``ust_jrot`` during the core run, never both in a cycle) and one slice read a cycle for
``ust_jseq`` (``jseq_mem_re``, ``jseq_mem_addr``), whose data ``jmem_rd_data`` follows the address
by ``UST_JEV_MEM_RD_LAT`` cycles. A read of a slice in the cycle of a write to the same slice is
never issued.

Job control
~~~~~~~~~~~

``ust_jctl`` contains the precoder's register block ``ust_ctl_regs``, two ``ust_ctl_fifo``
instances (the 16-entry queue of descriptor addresses and the 16-entry FIFO of ``{tag, status}``)
and the job sequencer ``ust_jctl_seq``. The register block is given the engine's QLEVEL and status
word widths, ID and build words as parameters, taken from ``ust_jev.vh``. The sequencer holds one
command valid until ``jdma_cmd_ready`` takes it and waits for ``jdma_cmd_done`` before the next.
The descriptor is checked in the cycle after its read ends, from the registered words, and every
reason is evaluated at once, so the lowest one applies. The record is assembled from registers that
are cleared when a job is taken and filled at the done of the load and at ``jout_done``, so a job
that never computes writes zeros in words 2 to 15 without a case of its own. A record write that
fails changes only the completion: its status keeps bits 16 to 19 and takes code WRITE_ERROR with
reason zero.

DMA
~~~

``ust_jdma`` runs each command on its stream: the descriptor and the R load on the read stream
(``ust_jdma_load``), the three stores on the write stream (``ust_jdma_store``). Each stream has
one ``ust_dma_burst`` generator, unchanged from the precoder, which splits a command into bursts
of at most 16 beats that end at 4 KB boundaries and keeps at most 8 outstanding.

The load takes the two header beats into 64 exponent registers and forms e_max over rows 0 to
M - 1 in a three-stage tree of 4-input maxima, during which the first element beat waits in a
one-beat buffer. A walker then cuts the buffered beat into segments, each ending at the end of the
beat, of a row or of a slice, so a beat whose 8 elements lie in one row slice takes one cycle and a
beat that crosses a row end takes one more cycle per row end. A segment passes three stages.
The first selects the row's exponent relative to e_max (clamped at -128, below which every part
underflows), while 16 converters ``ust_jdma_from_bf`` register the magnitude, the leading-zero
count and the normalized fraction of each part of the buffered beat. In the second the converters
add the row's exponent and flush underflows, which gives the result of the library's
``ust_bf_to_fp``. The parts are then widened by ``ust_fp_widen``, and the imaginary part is
conjugated, or cleared on the diagonal.
The third places the segment into a slice register at the segment's offset. The conversion is
split at the shift because the negation, the count and the exponent arithmetic of a part do not
fit one clock cycle together at the slow corner.
The slice is written to the column store when its last segment is placed, with zeros past
element M - 1. The pad column of an odd M is written in the first cycles of the command, while
the header is still being read. At M = 64 the load ends 525 cycles after its first AR handshake.

The store feeds one beat pipeline from four sources in order: the one or two exponent beats,
the eigenvector elements, the eigenvalue beats and the two record beats. Eigenvector slices from
the core wait in a four-entry buffer, one entry per credit, and a second walker takes up to 8
elements a cycle from the head slice into the output beat, so a column that starts inside a beat
(M not a multiple of 8) continues the beat of the column before it. The elements are converted
with the column's exponent from ``jout_vexp`` by ``ust_jdma_conv``, which gives the result of
``ust_fp_to_bf`` over two cycles with a register after the mantissa shift, and the beat is
assembled with
a strobe for each element placed. Beats enter an 8-entry W FIFO only into room reserved when the
beat starts. ``ust_jdma_wlen`` takes each burst length when its address is first shown, before
AWREADY, and drives WLAST from it, so W never waits for the address handshake.

Sweep core
~~~~~~~~~~

The sweep core is ``ust_jseq``, ``ust_jmem`` and ``ust_jrot``. It runs a job as a sequence of
passes over column pairs. ``ust_jseq`` issues the slice reads of one pair at a time (slice 0 of p,
slice 0 of q, then slice 1 of each when M > 32), ``ust_jmem`` returns each slice two cycles later,
and ``ust_jrot`` sends both columns of the pair through its 16 lanes, half a slice a cycle. A pair
therefore takes two cycles at M <= 32 and four above. Every pass uses the same path and differs
only in what the lanes apply and where their results go.

.. list-table::
   :header-rows: 1

   * - pass
     - pairs, in issue order
     - lanes apply
     - results go to
   * - first Gram pass
     - (2i, 2i+1) for i = 0 to P-1
     - the identity
     - Gram sums of each pair, requests for step 1
   * - sweep step
     - (t[i], b[i]) of the step's arrangement
     - (c, s) of the pair from the rotation table
     - the column store, and the Gram sums of the next step's pairs
   * - norm pass
     - (2i, 2i+1)
     - the identity
     - alpha and the largest part of each column c < M
   * - scale pass
     - (c, c) with c the column of rank r, r = 0 to B_out-1
     - 1/sigma of rank r, s = 0
     - the eigenvector stream

Column store
^^^^^^^^^^^^

``ust_jmem`` holds A in 32 ``ust_ram_1r1w`` wrappers of 128 words by 64 bits, each of which maps to
one fakeregfile_128x64 macro. Wrapper e holds element e of every slice, and the word address is
2 x column + slice. One write port serves the load (``jdma_mem_*``) and the sweep
(``jrot_mem_*``), which never write in the same cycle. The macro registers its read data on the
read clock (its Liberty view has a rising-edge arc from ``rclk`` to ``rdata_out``), and ``ust_jmem``
registers it once more before it leaves the unit, so the read latency is two cycles
(``UST_JEV_MEM_RD_LAT``). The second register keeps the wires from the 32 macros to the lanes out
of the macro's access time. The simulation model returns the old word when a slice is read on
the edge that writes it, which the Liberty view does not describe. The core never issues such a
read, and a bound assertion checks it, so nothing depends on that behaviour.

Sequencer
^^^^^^^^^

``ust_jseq`` keeps the arrangement t[0..31], b[0..31] in flops and moves it at the end of every
sweep step by the rule of the specification. A pair is issued whole: its 2 or 4 reads go out on
consecutive cycles, each with an operation word for ``ust_jrot`` (below). A sweep pair i is
issued only when its rotation is in the table and neither of its columns is marked in the
scoreboard.

The rotation table holds (c, s) for 2 x 32 pairs, one half per step parity, with a valid bit per
entry. Results of ``ust_jang`` arrive in request order, which is pair order within a step, so the
write half flips after pair P-1. A sweep pair clears its entry when it issues. The first Gram
pass writes no column, and its requests fill the table for step 1.

The scoreboard has one bit per column. A sweep pair sets the bits of both its columns when it
issues, and the write of the column's last slice clears it. A column is next read at least one
dependence chain later, so the scoreboard never stalls in practice, and it keeps the rule
independent of the latencies.

Every result from ``ust_jang`` is counted against the sweep it belongs to: rotations with
``jang_rot_apply`` and the largest ``jang_rot_ratio``. The counts of a sweep are latched when its
last result arrives, which is always before the sweep's last pair issues. After the last step of
sweep w the sequencer stops when the latched count is zero or w = S, and copies the counts and w
into ``jseq_sweeps_run``, ``jseq_rotations``, ``jseq_ratio`` and ``jseq_converged``. The Gram
requests of the last step still go to ``ust_jang``, and their results are discarded. The norm pass
starts once the lanes are empty and every request has its result. ``jseq_rank_start`` pulses when
M results have come back on ``jang_sig_valid``. The scale pass starts on ``jdma_vec_start`` with
``UST_JEV_VEC_CREDITS`` credits and takes ceil(M/32) credits as each rank issues.

Operations from ``ust_jseq`` to ``ust_jrot`` go with each read, or alone for a bubble:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``jseq_op_valid``
     - 1
     - one slot of a pair or a bubble this cycle
   * - ``jseq_op_bubble``
     - 1
     - the slot carries no read (the pass's extra Gram slot, below)
   * - ``jseq_op_side``, ``jseq_op_slice``, ``jseq_op_last``
     - 1 each
     - p (0) or q (1), the slice, and the pair's last slice
   * - ``jseq_op_col``, ``jseq_op_pair``
     - 6, 5
     - the column read and the pair index in its pass
   * - ``jseq_op_mode``
     - 2
     - ``UST_JMODE_FIRST``, ``_SWEEP``, ``_NORM`` or ``_SCALE``
   * - ``jseq_op_cp``, ``jseq_op_cq``, ``jseq_op_s``
     - 32, 32, 64
     - the factors of p and q and the complex s, one for the whole pair
   * - ``jrot_idle``
     - 1
     - from ``ust_jrot``: no slot, write or request in flight

Rotation lanes
^^^^^^^^^^^^^^

Each lane takes element j of p and of q and forms p' = c_p p - conj(s) q and q' = s p + c_q q,
with c_p = c_q = c during the sweeps. Every product is ``ust_jev_mul``, the engine's multiplier
(described with the angle unit below), which gives the result of ``ust_fp_mul`` one cycle later,
in four cycles. The two complex products are ``ust_jrot_cmul`` (eight
cycles), which is ``ust_cmul`` on these products with a second copy of its first operand for the
cross products, and the four real products wait four cycles for them. The final sums are
``ust_fp_add``, so a lane takes 12 cycles and every product and sum is rounded as the arithmetic
rules say. Elements at or above M are zeroed as they leave the lanes and again at the Gram input.
The half of p that waits for q is held in a slice register, and the second half of q in a half
register. Each lane registers its operands, c and s after the half select, so that neither the
select nor the broadcast of c and s sits in front of the multipliers. Every multiplier has
operand registers of its own (three copies of p and of q, two of c_p and of c_q, four of s),
so that no register bit drives more than one multiplier. A sweep writes p' back in the cycle of
its second half and q' one cycle later. In the
scale pass c_p is 1/sigma and s is zero, so p' is the product of each part with 1/sigma rounded
once, and it goes to ``jrot_vec_data`` in place of the store.

Held columns
^^^^^^^^^^^^

Pair i of the next step takes one column from pair i-1 and one from pair i+1 of the present
step (pair 0 from pairs 0 and 1, the last pair from the last two). The column that leaves the
lanes first waits in the held-column buffer: four slots of one column each (16,384 bits of
flops), indexed by the next step's pair modulo four.

.. list-table::
   :header-rows: 1

   * - present pair leaving the lanes
     - written to the buffer
     - Gram formed
   * - 0
     - p' as next pair 0 (slot 0), q' as next pair 1 (slot 1)
     - none
   * - i = 1 to P-2
     - p' as next pair i+1 (slot (i+1) mod 4)
     - next pair i-1: slot (i-1) mod 4 with q'
   * - P-1
     - p' in slot (P+1) mod 4
     - next pair P-2: slot (P-2) mod 4 with q'
   * - bubble after P-1
     - none
     - next pair P-1: slot (P-1) mod 4 with slot (P+1) mod 4

At the last pair two Grams are due in the same cycles. The core holds the fourth column and
issues a bubble of one pair's length after the last pair, in which the Gram path takes both
operands from the buffer. This costs one pair a step (3% at M = 64). At M' = 2, and in the first
Gram pass and the norm pass, the Gram path takes p' and q' of the same pair straight from the
lanes and no bubble is issued.

Gram sums
^^^^^^^^^

For each group of 16 elements (one lane cycle) the Gram path forms alpha, beta, Re gamma and
Im gamma as fused dot products of 32 real terms each (``ust_jrot_dot``). The terms are exact
products of 24-bit mantissas. Each is shifted right to the largest exponent of its group and
truncated to 48 bits, given its sign, and the group is summed exactly in 58-bit two's
complement. The two groups of a slice, and then the two slices of a column, are combined by
``ust_jrot_comb``: the partial with the smaller exponent is shifted right arithmetically and
added, and a partial that is exactly zero takes no part in the alignment. ``ust_jrot_round``
then normalizes and rounds the sum once to the wide format, to nearest even, with the flush and
saturation of the arithmetic rules. A sum S at a group exponent E (the sum of two biased
exponents) has the value S 2^(E - 300). The truncation costs at most 2^-42 of the largest term
of a group, which is far below one ulp of alpha and beta and below 2^-40 sqrt(alpha beta) for
gamma. The testbench models this sum bit for bit. The norm pass uses the same path, alpha from p
and beta from q, and keeps the largest part magnitude of each column in a running maximum beside
it. The largest part of the 32 parts of a half slice is found by a tree of compares over three
stages, two levels each.

Adds of 58 bits are split over two stages (low half, then high half with the carry), because a
carry chain of that length does not fit in one cycle of this library at the slow corner.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - Gram input register, one copy of x and y for the norms and one for gamma
     - 1
   * - partial products, 12 x 6 bits then 12 x 12, exponent sums
     - 2
   * - 48-bit products, largest exponent of the group
     - 1
   * - alignment, ones' complement of negative terms, count of negative terms
     - 1
   * - carry-save tree of the 32 terms and the count, to two operands
     - 1
   * - final add, low and high halves
     - 2
   * - group combine: order, shift, low add, high add (again for the slices when M > 32)
     - 4 (8)
   * - choice of the one-slice or two-slice sum, ones' complement of a negative sum
     - 1
   * - magnitude, leading zeros, normalize, round
     - 4
   * - request register
     - 1

Dependence chain
^^^^^^^^^^^^^^^^

Up to M = 38 a sweep step is bound by the chain from pair 1 of step t to pair 0 of step t+1,
which needs the q column of pair 1. Counted from the cycle in which ``ust_jseq`` presents the
read of slice 0 of q of pair 1 to the read of pair 0 of the next step, at M <= 32:

.. list-table::
   :header-rows: 1

   * - link
     - cycles
   * - read latency, to the lane input select
     - 2
   * - lane input register
     - 1
   * - rotation lane, second half
     - 13
   * - Gram sums, from the lane output to ``jrot_gram_valid``
     - 18
   * - ``ust_jang``, request to result
     - 37
   * - table write, issue decision, read register
     - 2
   * - total
     - 73

A step is three cycles longer than the chain, the offset of that read from the start of the
step, so it takes 76 cycles with the 37 cycles of ``ust_jang``. Every cycle added to the chain
adds one cycle a step, 248 cycles in eight sweeps at M = 32. Above M = 32 the second slice adds
two cycles of lane input and four of slice combine (84 cycles a step), and from M = 40 the lane
work of P + 1 pairs, 4 (P + 1) cycles, is the longer. The sequencer spends one further cycle
between two steps of the lane-bound sizes. The unit testbench (``make test-jrot``) measured these
step periods with its stand-in for ``ust_jang`` answering after 37 cycles:

.. list-table::
   :header-rows: 1

   * - M
     - cycles a step
     - lane utilization over the sweeps
   * - 8, 16, 32
     - 76
     - 
   * - 48
     - 101
     - 95.1%
   * - 64
     - 133
     - 96.3%

With the stand-in 10 cycles slower the step at M = 32 takes 86 cycles. Eight sweeps at M = 32
and tau = 0 take 18,804 cycles of steps, and the core run from ``jctl_run_start`` to the last
eigenvector slice of a 32-column scale pass takes 19,247 cycles. The load, the ranking and the
stores of a whole job are not part of that figure.

Rotation unit
~~~~~~~~~~~~~

``ust_jang`` takes one request a cycle and answers every request after exactly 37 cycles, in
request order. It has no stall and no table of its own: the consumer of ``jang_rot_*`` keeps the
rotations of a step. Rotation and norm requests share the output timing, so a norm result can
never overtake a rotation result or the reverse.

The rotation is computed in a rearranged but equivalent form. With r1 = 1/h,
y = 1 + \|d\| r1 and r2 = 1/sqrt(2y), the specification's q = 1/sqrt(2h(h + \|d\|)) equals
r1 r2, so c = y r2 and s = sign(d) 2 gamma r1 r2. After d every step adds non-negative terms, so
nothing cancels. The two reciprocal square roots and their inputs are formed as follows:

- d is taken at the extended exponent range, so a difference of two tiny norms is not flushed.
- d and gamma are scaled together by a power of two that brings the largest of d, Re(gamma) and
  Im(gamma) into [1, 2). The rotation does not change under this scaling, e lies in [1, 36) and no
  square flushes. A part more than 2^126 below the largest becomes zero.
- e = d^2 + 4 \|gamma\|^2 is one fused step: exact mantissa squares, a fixed-point sum truncated
  below 2^-28 and one rounding.
- y = 1 + \|d\| r1 is formed in fixed point from the exact product (x = \|d\| r1 is at most
  one), with one rounding.
- The reciprocal square roots use the library's table and evaluation (``ust_fp_rsqrt_table``,
  ``ust_fp_quad``) without the three output registers that ``ust_fp_rsqrt`` adds, in 7 cycles.

The last stage brings c^2 + \|s\|^2 to one. It forms delta = c^2 + \|s\|^2 - 1 exactly from the
mantissa squares (fixed point, 2^-34 at the lsb) and replaces each of c, Re(s) and Im(s) by
v (1 - delta / 2), formed in fixed point with eight guard bits and rounded once. To keep each
stage short, every square is shifted into place inside its multiplier, and delta is summed in
two parts: its low 17 bits, which the correction uses, and the bits above them, which only
decide whether delta is in range. The neglected
term is 3 delta^2 / 8, far below an ulp. A delta of 2^-18 or more cannot come from the chain and
is left uncorrected. The same stage applies the identity, the rule that sets c to one, and the
sign of d.

.. list-table:: Rotation chain
   :header-rows: 1

   * - step
     - module
     - cycles
     - ready at
   * - d = beta - alpha, extended range
     - ``ust_fp_add``
     - 4
     - 4
   * - scale, e = d^2 + 4 \|gamma\|^2
     - ``ust_jang_sumsq``
     - 5
     - 9
   * - r1 = 1/sqrt(e)
     - ``ust_jang_rsqrt``
     - 7
     - 16
   * - y = 1 + \|d\| r1, and 2 gamma r1
     - ``ust_jang_onep``, ``ust_jev_mul``
     - 4
     - 20
   * - r2 = 1/sqrt(2y)
     - ``ust_jang_rsqrt``
     - 7
     - 27
   * - c = y r2, s = 2 gamma r1 r2
     - ``ust_jev_mul``
     - 4
     - 31
   * - normalization, identity and c = 1 rules, sign of d
     - ``ust_jang_fix``
     - 6
     - 37

Each reciprocal square root drives three multipliers. It has one output register for each
(``ust_jang_rsqrt`` with three copies, kept apart in synthesis), and those multipliers form their
partial products over two cycles (12 x 6 bits, then 12 x 12), because synthesis otherwise shares
the operand logic of the three and the 12 x 12 product behind that fan-out misses the clock at
the slow corner. These are ``ust_jev_mul``, the engine's one multiplier, which the rotation lanes
use as well. It gives the result of ``ust_fp_mul`` one cycle later, and it adds the high half of
the product for both carries of the low half, so that the all-ones flag of the rounding does not
wait for the whole carry chain. ``ust_jang_onep`` forms its mantissa product
over the same two cycles. In ``ust_jang_sumsq`` each square is
shifted into the fixed-point sum in a stage of its own after the product. With this unit the
dependence chain of a step at M = 32 is 73 cycles, against 80 with a rotation unit of 44 cycles
(the other links unchanged).

The threshold test and the rule for c run beside the chain (``ust_jang_gate``). The squares and
alpha beta are products at the extended range, so none of them flushes or saturates. The test
compares \|gamma\|^2 with the exact product of the rounded tau^2 and alpha beta, and the rule
compares 2^26 \|gamma\|^2 with the exact square of d, both on the mantissas. Both are ready at cycle
9. The ratio \|gamma\| / sqrt(alpha beta) is formed as X rsqrt(X Y) 2^(kx - ky), where \|gamma\|^2 =
X 2^(2 kx) and alpha beta = Y 2^(2 ky) with X and Y in [1, 4), so neither the product nor the
root leaves the wide range (``ust_jang_ratio``, ready at cycle 23). A norm request enters the same
path with X from alpha and Y = 1, which gives sigma = X rsqrt(X) 2^kx and
1/sigma = rsqrt(X) 2^-kx.

The correction stage costs six cycles. It was kept because of these figures of the unit test
(random pairs, special pairs, and the chain of 10^4 rotations at tau = 0), taken on the design
and on a copy with the correction switched off:

.. list-table:: Effect of the normalization stage
   :header-rows: 1

   * - figure
     - without the stage
     - with it
   * - largest \|c^2 + \|s\|^2 - 1\|, random pairs
     - 3.48 x 2^-24
     - 1.39 x 2^-24
   * - mean of c^2 + \|s\|^2 - 1, special pairs
     - -0.119 x 2^-24
     - -0.012 x 2^-24
   * - relative drift of the Frobenius norm over the chain
     - 2^-21.8
     - 2^-24.3

Without the stage the largest error is 0.87 of the bound of 2^-22, and an error analysis of the
chain (two reciprocal square roots within 2 ulp and seven roundings) allows more than the bound.

Ranking and beam rule
~~~~~~~~~~~~~~~~~~~~~

``ust_jout`` keeps the largest part of each column from its norm request (64 x 31 bits). When the
column's sigma and 1/sigma arrive, it multiplies the largest part by 1/sigma with ``ust_fp_mul``,
which rounds as the scale pass does, and takes the exponent byte E_max - 126 of the product (zero
for a zero column). Four cycles later it inserts the column into a sorted list of 64 entries of
sigma, 1/sigma, column index and exponent byte. Every entry compares the new sigma with its own
(positive wide values compare as unsigned integers, equal values by column index), and the
entries that the new column beats move down by one, so the list is in rank order after each
insertion and ranking ends with the last one. The list itself drives ``jout_eig``, ``jout_inv``
and ``jout_order``. It is cleared at ``jctl_run_start``, and columns at or above M are ignored.

The prefix sums S_b start five cycles after ``jseq_rank_start`` and take one entry a cycle. The list
falls, so each sigma is at most the sum it joins and the sum's exponent grows by at most one a step.
Two cycles ahead, each sigma's shift is formed against the sum's exponent of that cycle for a
growth of zero, one and two, with its sticky bit from the position of its lowest one. One cycle
ahead the sigma is aligned by the two shifts that the step before left, and the add picks the
alignment that the previous step left. The sum and both of its rounded values are
formed at once, and the exponent is picked from held values, so the loop is one add and a select.
Every S_b is stored a cycle after it forms. Then f S_M is one rounded product, B_out is one more
than the number of b up to B_max with S_b below it (the sums never fall), capped at B_max, and B_out
is B_max when f is zero. The fraction is S_B rsqrt(S_M^2) on both sums scaled so that S_M lies in
[1, 2). The error bounds of the square, the root and the product add up to about 2.7 ulp.
``jout_rank_deficient`` is set when the sigma of rank B_out - 1 is zero, and ``jout_vexp`` keeps the
exponent bytes of ranks below B_out.

.. list-table:: Result timing
   :header-rows: 1

   * - step
     - cycles
   * - last sigma to the end of ranking
     - 5
   * - ``jseq_rank_start`` to ``jout_done``
     - M + 27, of which the prefix sums take M and f S_M, B_out and the fraction 17

With the norm pass at two cycles a column and the 37 cycles of ``ust_jang``, the norms, ranking
and beam rule take about 128 + 37 + 91 = 256 cycles at M = 64.
