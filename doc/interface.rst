Uster-WMMSE interface specification
===================================

Uster-WMMSE computes downlink WMMSE precoders, one subband job at a time. Software writes a job
descriptor and the channel into memory, pushes the descriptor address into a register, and later
pops a completion that points it to the precoder and the result record the block has written back.
This document specifies everything seen at the ports of ``ust_top``: the signals, the registers,
the memory layouts, the arithmetic and the algorithm. A testbench and a reference model can be
written from it alone.

Builds
------

Two builds ship. They differ only in the constants below, which are also readable from the
``BUILD`` and ``BUILD2`` registers.

.. list-table::
   :header-rows: 1

   * - constant
     - large
     - small
   * - M_max, transmit antennas
     - 64
     - 32
   * - L_max, layers
     - 16
     - 8
   * - K_max, users
     - 16
     - 8
   * - N_max, receive rows
     - 64
     - 32
   * - lanes
     - 32
     - 8
   * - AXI4 data width (bits)
     - 256
     - 128
   * - build id
     - 0x4c
     - 0x53

Ports
-----

There is one clock and one reset. ``rst_n`` is also the ARESETn of both AXI ports.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - function
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted asynchronously
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - address 12, data 32
     - AXI4-Lite register port. Signals: ``awaddr``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
       ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``,
       ``rready``.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - master
     - address 32, data 256 or 128, id 4
     - AXI4 memory port. Signals: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awlock``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
       ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``,
       ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``,
       ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``,
       ``rready``.

The master issues only INCR bursts of full data width (``axsize`` = log2 of the width in bytes),
at most 16 beats long, never crossing a 4 KB boundary, all with ID 0, ``axcache`` = 0011,
``axprot`` = 000 and ``axlock`` = 0. Write strobes are set for exactly the bytes that the block
defines below, so no other byte is ever written, and a byte whose strobe is off is driven as
zero. The bursts are grouped into the memory commands listed under the order of memory accesses,
and an SLVERR or DECERR response on any beat of a command counts as an error of that command.
A command that receives an error response still issues every burst and takes every response.

Reset
-----

While ``rst_n`` is low the register port holds ``awready``, ``wready``, ``arready``, ``bvalid`` and
``rvalid`` low, the master holds ``awvalid``, ``wvalid``, ``arvalid`` low and ``bready``,
``rready`` low, and ``irq`` is low. Reset is released inside the block two clock edges after
``rst_n`` rises, and the register port raises its ready signals one cycle after the release. A
register request that is held valid from the first cycle after ``rst_n`` rises is therefore
accepted.

Reset empties the descriptor queue and the completion FIFO, clears every register to its reset value
and drops the job in flight. No completion is produced for a dropped job. Its output V and record
may be partly written, so software must not read them, but no byte outside those two areas is
written. Bursts in flight are abandoned, as AXI allows only because the interconnect and the memory
are reset with the block. The contents of the block's internal memories are not cleared, and every
job writes each region before it reads it.

Registers
---------

All registers are 32 bits wide at 4-byte aligned addresses, decoded from address bits [11:2], so
an unaligned address reaches the register of its word. Writes with a partial ``wstrb`` write only
the enabled bytes. A write of ``PUSH`` takes the bytes whose strobe is off as zero, and one with no
strobe at all does nothing and answers OKAY. Reads and writes of addresses not listed answer
SLVERR and change nothing. Writes to read-only registers are ignored and answer OKAY. A read of
``PUSH`` returns zero. Bits outside the listed fields read as zero.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x55535457
     - identification
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] M_max, [15:8] L_max, [23:16] K_max, [31:24] N_max
   * - 0x008
     - ``BUILD2``
     - RO
     - build
     - [7:0] lanes, [15:8] AXI4 data width in bytes, [23:16] build id
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``. The sequencer starts a job only while it is set. Clearing it lets the jobs
       in flight finish: the running job and the one already taken ahead of it.
   * - 0x014
     - ``STATUS``
     - RO
     - 0x4
     - [0] busy, a job is in flight. [1] the queue is full. [2] the queue is empty. [3] a
       completion is waiting.
   * - 0x018
     - ``PUSH``
     - WO
     - 
     - descriptor address. The write is refused with SLVERR, and a bit of ``ERROR`` is set, when
       the queue already holds 32 entries or when bits [5:0] of the address are not zero. A
       refused push changes no entry.
   * - 0x01c
     - ``QLEVEL``
     - RO
     - 0
     - [5:0] descriptors waiting in the queue, 0 to 32, not counting the job in flight
   * - 0x020
     - ``COMP_STATUS``
     - RO
     - 0
     - status word of the oldest completion, zero when there is none
   * - 0x024
     - ``COMP_POP``
     - RO
     - 0
     - [31] valid, [15:0] tag of the oldest completion. A read that returns valid removes that
       completion.
   * - 0x028
     - ``IRQ_EN``
     - RW
     - 0
     - [0] completion interrupt enable
   * - 0x02c
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] set when a completion is added to the FIFO
   * - 0x030
     - ``ERROR``
     - RW1C
     - 0
     - [0] a push was refused because the queue was full. [1] a push was refused because its
       address was misaligned. A push that is both sets both bits.

``irq`` is high while any bit of ``IRQ_STATUS`` and the same bit of ``IRQ_EN`` are both set. It
comes straight from a register loaded with the next values of both, so it changes only at a clock
edge and never pulses when a write of ``IRQ_EN`` meets a completion.

The register port takes one write and one read at a time, and AW and W may arrive in either order
or together. A write acts in the cycle after the later of its AW and W handshakes, and a read in
the cycle after its AR handshake. Where requests meet on one register in that cycle the outcome
is fixed:

- A read and a write of ``IRQ_STATUS`` or ``ERROR`` act in the order write, then read.
- A hardware event that sets a bit of ``IRQ_STATUS`` or ``ERROR`` in the same cycle as a write of
  one to that bit leaves the bit set. A read of ``IRQ_STATUS`` in the cycle in which a completion
  sets its bit returns the value before the set.
- A read of ``STATUS``, ``QLEVEL``, ``COMP_STATUS`` or ``COMP_POP`` shows the queue and the
  completion FIFO as they were before the pushes, takes and completions of its cycle. The busy
  bit of ``STATUS`` follows the sequencer rather than the queue, and in a read that acts within
  one cycle of a take or a completion either value is allowed.
- A push in the cycle in which the sequencer takes an entry is refused if the queue held 32
  entries before that cycle.
- A write that clears ``ENABLE`` in the cycle in which the sequencer takes an entry does not stop
  that entry, which runs as a job in flight.
- A read of ``COMP_POP`` in the cycle in which a completion is added to an empty FIFO returns
  not valid. The new completion is seen by the next read.
- Only a ``COMP_POP`` read removes a completion. Software that reads ``COMP_STATUS`` while
  ``STATUS[3]`` shows a completion waiting, and then ``COMP_POP``, takes that completion whole. A
  ``COMP_STATUS`` read of an empty FIFO returns zero, which is also the status word of a job that
  completed OK with no status bit set.

The completion FIFO holds 32 entries. When it is full the sequencer waits before it retires the
next job, so no completion is ever lost.

Jobs
----

A job is described by a descriptor of 320 bytes at a 64-byte aligned address. Software writes
the descriptor, the channel and, for a warm start, the start precoder into memory, then writes
the descriptor address to ``PUSH``. The block runs jobs one at a time in queue order, and
while one computes it reads and checks the next descriptor and loads that job's channel. For each
job it reads the descriptor, validates it, reads the channel, computes, writes the precoder and
then the result record, waits for every write response, and then adds ``{tag, status}`` to the
completion FIFO and sets ``IRQ_STATUS[0]``. Every descriptor pushed and not dropped by a reset
completes exactly once, in push order.

Descriptor
~~~~~~~~~~

Words are 32-bit little-endian at byte offset 4 x word. Floating fields use the wide format
(below), which has the bit layout of IEEE single precision.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [6:0]
     - M, transmit antennas
   * - 0
     - [12:8]
     - K, users
   * - 0
     - [19:16]
     - I, iteration limit
   * - 0
     - [23:20]
     - R, section round count
   * - 0
     - [24]
     - start mode: 0 matched filter, 1 warm start
   * - 1
     - [15:0]
     - tag, returned in the completion and the record
   * - 2
     - 
     - P, power budget
   * - 3
     - 
     - convergence threshold, zero disables the test
   * - 4
     - 
     - H address
   * - 5
     - 
     - warm-start V address, read only for a warm start
   * - 6
     - 
     - output V address
   * - 7
     - 
     - record address
   * - 16 + 4k
     - [2:0], [9:8]
     - N_k receive rows, d_k streams of user k
   * - 17 + 4k
     - 
     - alpha_k, priority weight
   * - 18 + 4k
     - 
     - sigma_k^2, noise power

Unlisted words and bits are ignored. User entries run for k = 0 to 15 in both builds, and only
the first K are read for meaning. Users are stacked in order: user k's rows of H are rows
N_0 + ... + N_(k-1) onward, and its layers are layers d_0 + ... + d_(k-1) onward. N is the sum of
N_k and L the sum of d_k.

Validation
~~~~~~~~~~

A descriptor that breaks any rule below is rejected. Nothing more is read for it, no internal
state of the next job is touched, and it retires in its turn with status REJECTED and the
lowest-numbered reason that applies. Per-user rules apply to users 0 to K-1 when K itself is
valid.

.. list-table::
   :header-rows: 1

   * - reason
     - rule broken
   * - 1
     - 4 <= M <= M_max
   * - 2
     - 1 <= K <= K_max
   * - 3
     - 1 <= N_k <= 4
   * - 4
     - 1 <= d_k <= min(2, N_k)
   * - 5
     - L <= M and L <= L_max
   * - 6
     - reserved and never reported, because reasons 2 and 3 already keep N within 4 K_max = N_max
   * - 7
     - 1 <= I <= 8
   * - 8
     - 1 <= R <= 10
   * - 9
     - P positive and finite (sign 0, exponent 1 to 254)
   * - 10
     - every alpha_k positive and finite
   * - 11
     - every sigma_k^2 positive and finite
   * - 12
     - threshold zero (exponent field 0, whatever its sign and fraction), or positive and finite
   * - 13
     - H address 64-byte aligned
   * - 14
     - output V address, and for a warm start the warm-start V address, 64-byte aligned
   * - 15
     - record address 64-byte aligned

A rejected job's record is written unless the record address is misaligned, in which case the
job retires through the completion FIFO only.

Channel and precoder in memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Complex values are held in block-floating form. An element is 32 bits: the real part I in bits
[15:0] and the imaginary part Q in bits [31:16], each a 16-bit two's complement integer. With the
shared exponent e (a signed byte) the element's value is (I + jQ) x 2^(e - 15).

.. list-table::
   :header-rows: 1

   * - matrix
     - byte offset
     - contents
   * - H (N x M), at the H address
     - r
     - exponent of row r, for r = 0 to N-1
   * - 
     - 64 + 4 (r M + m)
     - element H[r, m]
   * - V (M x L), at a V address
     - l
     - exponent of column l, for l = 0 to L-1
   * - 
     - 64 + 4 (l M + m)
     - element V[m, l]

A read of H or of a warm-start V starts at its 64-byte aligned address and covers the whole exponent
area of 64 bytes, whatever N or L is, and then the elements up to and including the beat that holds
the last element byte. With D the data width in bytes and E the number of elements (N M or L M), it
reads 64 + D ceil(4 E / D) bytes. Bytes read and not used are ignored. The block writes the emitted
V with strobes on bytes 0 to L-1 and 64 to 64 + 4LM - 1 of the output V address and on no other
byte.

The emitted V is converted from the internal fp24 values column by column. Let E_max be the
largest biased exponent over the real and imaginary parts of the column's nonzero values. The
column exponent is e = E_max - 126, clamped to -128 to 127, or 0 for an all-zero column. Each
part becomes round-to-nearest-even(x 2^(15 - e)), saturated to -32768 to 32767.

Result record
~~~~~~~~~~~~~

The record is 64 bytes at the record address and is always written whole. Bits outside the
listed fields read as zero.

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - status word
   * - 1
     - [15:0] tag
   * - 2
     - final multiplier mu (wide)
   * - 3
     - [3:0] n, the number of WSR values reported
   * - 4 to 11
     - WSR_1 to WSR_8 (wide), zero past n
   * - 12 to 15
     - zero

A job that never computes, because it is rejected or a read fails (REJECTED or READ_ERROR), has a
record with mu = 0, n = 0, words 4 to 15 zero and status bits 16 to 21 clear.

Status word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - [3:0]
     - code
     - 0 OK, 1 REJECTED, 2 DESC_ERROR, 3 READ_ERROR, 4 WRITE_ERROR
   * - [15:8]
     - reason
     - reject reason, zero otherwise
   * - 16
     - NUMERIC
     - a non-positive pivot of some R'_k was replaced by sigma_k^2, or a pivot of some scaled
       R'_k or the product that the user unit forms for a single-stream user's T_k saturated
       (Number formats)
   * - 17
     - NONMONOTONE
     - the sum-rate guard stopped the job and the earlier V was emitted
   * - 18
     - CONVERGED
     - the convergence test stopped the job
   * - 19
     - MU0_INFEASIBLE
     - the mu = 0 probe of some iteration was infeasible
   * - 20
     - START_V
     - the emitted V is the start V, and the reported multiplier is zero
   * - 21
     - SEARCH_FAIL
     - the probe at the final mu of a search, or the second run of its probe 0, was infeasible,
       the job stopped and the V that entered that iteration was emitted

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - outcome
     - status code
   * - any validation rule broken
     - nothing more is read, the record is written if its address is aligned
     - REJECTED
   * - error response while reading the descriptor
     - no record is written, the tag in the completion is zero
     - DESC_ERROR
   * - error response while reading H or the warm-start V
     - the job stops, no V is written, the record is written with n = 0
     - READ_ERROR
   * - error response on a write of V
     - the record is still written, with mu, n and the WSR values of the job
     - WRITE_ERROR
   * - error response on the record write
     - the completion carries the status with reason 0 and the job's status bits, for every job, a
       REJECTED or READ_ERROR one included
     - WRITE_ERROR

The next job is never disturbed by an error of the one before.

Order of memory accesses
~~~~~~~~~~~~~~~~~~~~~~~~

The master reads and writes memory in five kinds of command, each made of one or more bursts:

.. list-table::
   :header-rows: 1

   * - command
     - bursts
   * - descriptor read
     - the 320 bytes at the descriptor address
   * - H read
     - the H footprint given under channel and precoder in memory, at the H address
   * - V read (warm start only)
     - the same footprint for V, at the warm-start V address
   * - V store
     - one beat of column exponents at the output V address, then the elements from offset 64
   * - record write
     - the 64 bytes at the record address

The master issues the bursts of each command in address order and ends a burst only at 16
beats, at a 4 KB boundary, after the exponent beat of a V store, or at the end of the command.
The reads run in a read stream and the writes in a write stream, and the two streams are
independent. Each stream runs one command at a time, issues the next burst of its command while
fewer than 8 are outstanding, and starts a command only after every R beat or B response of the
one before it has been received. The following order holds at the AXI port:

- Reads are made in job order. For each job the descriptor is read first, then H (unless the job
  is rejected or its descriptor read fails), then the warm-start V (warm start only, after an H
  read without error). Every read burst of a job is issued after the last R beat of the previous
  job's reads.
- Every R beat of a job is received before the first AW or W handshake of that job.
- Writes are made in job order. A job's V store comes first, and the AW and first W beat of its
  record write follow the B response of the last V burst. Every B response of a job is received
  before any write of the next job.
- A job's completion is added to the FIFO only after every B response of its writes has been
  received.
- A warm-start V read is issued only after every B response of every earlier job.
- Every read of a job is issued only after every B response of the job two places before it in
  the queue.

The descriptor and H reads of a job are not ordered against the writes of the job just before
it. While that job stores V and writes its record, the next job's descriptor and H can be read
before, between or after those writes, and R beats and W beats of the two jobs can alternate from
cycle to cycle. If software places the next job's descriptor or channel in bytes that the job
before it writes (its output V or record), the data read may be from before or after the write,
and which one is not defined. A warm-start V may be the output V of any earlier job.

The AXI writes are bufferable (``awcache`` = 0011), so a B response only shows that the
interconnect has taken the write. A completion makes the record and V visible to software only
where the interconnect returns B at a point that the CPU's reads observe.

The write stream never waits for the read stream. An AW, W or B handshake of a V store or record
write is never held back by read bursts in flight or by R beats not yet taken, and R beats are
never held back by writes. Two consequences can be checked at the ports:

- A V store has S = 1 + ceil(4 L M / D) W beats, with D the data width in bytes. When AWREADY
  and WREADY are held high and each B response comes within 16 cycles of its burst's last W beat,
  the last W beat of the store comes at most S + 16 cycles after its first AW handshake, whatever
  the read channels carry in those cycles.
- When the next job's H read has begun (its first AR handshake is done) before the running job's
  V store, and the memory then holds back every R beat of that H (RVALID low) until the running
  job's completion is in the FIFO, the running job still stores V, writes its record and
  completes. Its AW and W handshakes take place while the H read is stalled, and the H read then
  finishes as usual.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - name
     - layout, msb first
     - use
   * - wide
     - sign, 8-bit exponent biased by 127, 23-bit fraction
     - accumulators, Gram matrix, solver, user factors, scalars, descriptor and record fields
   * - fp24
     - sign, 8-bit exponent biased by 127, 15-bit fraction
     - stored H, V and G, array operands

Both are taken from the 24-bit format of *An FPGA-Based Real Time Lane Detection System*,
section 3.1.1, with the fraction widened to 23 bits for the wide format. With biased exponent E
from 1 to 254 the value is (-1)^s x 1.f x 2^(E - 127). E = 0 is zero, whatever the sign and
fraction. E = 255 is saturation, a magnitude above every finite value. There are no denormals,
infinities or NaNs. A complex value is a pair of reals with the real part in the low half.

The arithmetic rules are these:

- Add, multiply and the narrowing of wide to fp24 round the exact result to nearest even, with an
  unbounded exponent. A rounded result with E below 1 becomes +0 (all bits zero). One with E
  above 254 becomes saturation of its sign (E = 255, fraction 0).
- A saturated operand gives a saturated result of the usual sign, except that a product with a
  zero is +0. Two saturated addends of opposite sign give the first addend.
- An exact zero sum is +0.
- A complex product is (ar br - ai bi) + j (ar bi + ai br), each real product rounded and then
  each sum rounded. A complex sum rounds each part.
- The reciprocal square root is within 2 ulp of 1/sqrt(x) for every positive finite x, and
  gives exactly 2^-k times its result for x when x is multiplied by 4^k and the result stays in
  range. For x of zero or below it gives positive saturation, for a saturated x it gives +0.
- The solver's reciprocal q = 1/d is evaluated beside the reciprocal square root of the same d,
  not as its square. It is within 1 ulp of 1/d for every positive finite d and is held in the
  extended format below, so it never flushes. For d of zero or below it gives positive
  saturation, for a saturated d it gives +0.
- The solver's elimination update c - s p is a fused multiply-subtract. The exact value of
  c - s p is rounded once to the wide format by the rules of the first item, and flushing and
  saturation apply to that result only. A saturated c gives c. Otherwise a zero s or p gives c
  (+0 when c is zero), whatever the other factor, and a saturated s or p gives saturation with
  the sign of -s p.
- log2 is within 2^-20 plus one ulp of the result for every positive finite x, and exact at
  powers of two. For x of zero or below it gives negative saturation, for a saturated x positive
  saturation.
- The real part of a complex product is the sum ar br + (-(ai bi)), so when both products
  saturate the first one's sign wins. Results are canonical: zero is all bits zero and a
  saturated value has a zero fraction.
- Block-floating values convert to fp24 exactly, except that a value below 2^-126 in magnitude
  becomes zero.

Inside the solver the complex product of an elimination step and the reciprocal q are held in an
extended format of sign, 10-bit exponent biased by 511 and 23-bit fraction (E = 0 is zero,
E = 1023 saturation). The real products and the sums of the complex product round by the rules
above at that exponent range. It holds every product of two finite wide values and the reciprocal
of every positive finite wide value, so these never flush or saturate, and a saturated or zero
operand passes through as in the wide format. The multiplier s of the fused
multiply-subtract is q_k in the forward pass and r_s = 1/u_ss, converted exactly, in the back
substitution. Every stored row and every result stays in the wide format. Elimination therefore
works over the whole wide range of A, and the intermediate products conj(a_ki) a_kj may lie far
outside it.

Sums of squares and the scalars formed from them are held in the extended format too. The power
of V that the array sums as V is written, and the solver's ||Y||_F^2, ||X||_F^2, ||D||_F^2 and
tr(B), square wide or fp24 values, whose exponents can span twice the wide range. Each square and
each sum is rounded by the rules above at the extended exponent range, so none of them flushes or
saturates. The bounds of the search, p = ||Y||_F^2 - mu ||X||_F^2, the comparisons of p with P
and of ||Y||_F^2 with 2^16 P, and the scale factor sqrt(P / p) are computed at the same range from
these sums and from P, mu and the diagonal of B. Only mu_lo, mu_hi and the scale factor are
rounded to the wide format. For the infeasibility rule of the search, a norm or p counts as
saturated when its value is above the largest finite wide value.

A scale factor f outside the wide range (below 2^-126, or 2^128 and above) is applied in two
passes over V, first by 2^e and then by f 2^-e, where e is half the unbiased binary exponent of f
rounded toward zero. Both factors are wide values. The first pass is exact except that parts
below 2^-126 flush to zero, and only the second rounds.

Three quantities are held scaled by a power of two, so that the values the block forms stay
near one wherever the job's channel, noise, weights and budget lie in their ranges. Because every
such factor is a power of two, the results are those of the unscaled formulas, bit for bit, except
where a value, scaled or not, leaves the wide range.

- User k's rows of HV are multiplied by 2^-s_k and sigma_k^2 by 2^-2s_k as they enter step 2.
  With e_k the unbiased exponent of sigma_k^2 and h_k the largest unbiased exponent among the
  nonzero real and imaginary parts of user k's N_k rows of HV, as held in the wide format, over
  all L layers of the job,

  s_k = min(max(min(max(floor(e_k / 2), h_k + 4), floor((e_k + 100) / 2)), h_k - 60),
  floor((e_k + 126) / 2)),

  where the terms h_k + 4 and h_k - 60 are left out when every part is zero. Z_k, W_k, C_k, D_k
  and the rate are unchanged, and the factored matrix is R'_k 2^-2s_k. The first two terms put
  the scaled noise power below 4 and every scaled part below 2^-3 in magnitude, so every diagonal
  entry of the scaled R'_k is below 5. Where they would take the scaled noise power below
  2^-100, which needs the square of the largest part above 2^90 sigma_k^2, the third term keeps
  it at or above 2^-100, so a product of scaled parts that flushes is below 2^-26 times the
  scaled noise power. Where the square of the largest part exceeds about 2^222 sigma_k^2 that
  would take a scaled part to 2^61 or above, and the fourth term keeps every finite scaled part
  below 2^61, so every diagonal entry of the scaled R'_k is below 2^127. The scaled noise power
  then lies between 2^-126 and 2^-100, which the last term keeps, and a product of scaled parts
  that flushes is below 2^-126 only. The scaled noise power therefore lies in [2^-126, 4) for
  every job.
- The weight alpha_k enters step 2 as alpha_k 4^-a_k, with a_k = floor(f_k / 2) + 1 for f_k the
  unbiased exponent of alpha_k, so that it lies in [1/4, 1) and a product with its square root
  is never larger than the other factor. T_k is held as T_k 2^(s_k - a_k) and multiplied by
  2^(a_k - s_k) as step 4 reads it, and D_k is held as D_k 2^-a_k and multiplied by 2^a_k as the
  solver reads it, together with the factor 2^c below. The rate is weighted by alpha_k itself.
  Within the range below, every held entry of T_k and D_k lies below 2^65 in magnitude.
- Unless the last term sets s_k, every diagonal entry of the scaled R'_k is below 2^127. Where
  it does, s_k is zero or above, so the scaled R'_k is no larger than R'_k. No value of step 2
  saturates while W_k is below 2^125, every diagonal entry of R'_k is below 2^127, no pivot is
  replaced and, for a single-stream user among the last two users of the job, which the user unit
  may finish alone in a form of its own, the product p W_k of the last pivot p of the scaled
  R'_k (sigma_k^2 2^-2s_k where the user has fewer than four rows) and W_k is below 2^127. That
  product stays below 2^127 while W_k is below 2^124 and the first two terms set s_k, and while
  W_k times the largest diagonal entry of R'_k is below 2^224 sigma_k^2 and the third term sets
  it. Beyond that range values saturate by the rules above. A pivot of the scaled R'_k that
  saturates sets NUMERIC (Status word), and its reciprocal square root is +0, as for any
  saturated value. A saturated p W_k sets NUMERIC too and leaves T_k zero. A value that lies
  below 2^-126 as held flushes to zero with no flag, even where the quantity it stands for is in
  range: an entry of the held T_k, a part of HV scaled by 2^-s_k, or a product of scaled parts.
- The solver takes D multiplied by 2^c, with c = -floor(e_P / 2) for e_P the unbiased exponent of
  P, so Y and X are held multiplied by 2^c and p by 2^2c, and the search compares them with
  P 2^2c, which lies in [1, 4). mu, the bounds and every decision of the search are unchanged,
  and the saturation rule of the search applies to the scaled norms and p. X then
  lies near sqrt(p / P) times the reciprocal of G's scale. V = G^H X leaves the array multiplied
  by 2^c, and the scale check of step 7 removes the factor. With p the power of that V, the
  factor is sqrt(P / p) when mu > 0. When mu = 0 it is 2^-c if p <= P 2^2c and sqrt(P / p)
  otherwise. The pass runs when p is positive and the factor is not exactly one, since a pass by
  one would leave V as it is.
- A search that ends at mu = 0 with 0 < p(0) < 2^-64 P would leave X far below the scale that c
  gives it. Probe 0 then runs once more with c replaced by c_0 = -floor(e_0 / 2), for e_0 the
  unbiased exponent of p(0), so that p(0) 2^2c_0 lies in [1, 4). The search ends with mu = 0 and
  the X of that run, and the scale check of step 7 uses c_0 in place of c. When that run is
  infeasible, the search fails as at an infeasible final probe (step 4 of Multiplier search).

Algorithm
---------

One job computes the precoder of one subband. H_k is user k's N_k x M channel, H stacks all
users (N x M), and V = [V_1 ... V_K] is the M x L precoder. The power of V is ||V||_F^2.

Start
~~~~~

For a matched-filter start, column q of V_k (q < d_k) is the conjugate of row q of H_k, and V is
then scaled to power P. For a warm start V is read from memory and scaled down to P only if its
power exceeds P. Scaling multiplies every element by sqrt(P / p), where p is the power of V as
held in fp24, summed and applied as the extended format allows (Number formats). This start V is
V_1.

Iteration i
~~~~~~~~~~~

With V_i the precoder that entered iteration i, each iteration runs these steps.

1. HV = H V_i.
2. For each user, R'_k = sum over j != k of (H_k V_j)(H_k V_j)^H + sigma_k^2 I is factored as
   L_k L_k^H. A pivot of this factorization that is zero or negative is replaced by sigma_k^2 and
   sets NUMERIC. Only a later pivot can be replaced, because the first is sigma_k^2 plus squared
   magnitudes, and a sum of non-negative terms rounded to nearest is never below its larger term.
   Then Z_k = L_k^-1 H_k V_k, W_k = I + Z_k^H Z_k, and C_k is the upper-triangular
   factor with C_k C_k^H = W_k. For d_k = 2 the first pivot of C_k is computed without
   cancellation as ``1 + |c|^2 + ||z_1 - c z_2||^2``, where z_1, z_2 are the columns of Z_k and
   c = z_2^H z_1 / W_k[2,2]. The rate is r_k = log2 det W_k.
3. WSR_i = sum of alpha_k r_k. This is the sum-rate of V_i. The stopping rules below are applied
   here.
4. G = T H, where user k's block of T is T_k = sqrt(alpha_k) C_k^-1 Z_k^H L_k^-1 (d_k x N_k).
5. B = G G^H (L x L).
6. The multiplier search finds mu (below). Each probe solves (B + mu I) X = D with
   D = blkdiag(sqrt(alpha_k) C_k^H), through A = L_A L_A^H, Y = L_A^-1 D and X = L_A^-H Y, and
   gives p(mu) = ||Y||_F^2 - mu ||X||_F^2.
7. V_(i+1) = G^H X at the chosen mu. When mu > 0, V_(i+1) is scaled to power P. When mu = 0 it
   is scaled only if its power exceeds P.

Stopping and the emitted V
~~~~~~~~~~~~~~~~~~~~~~~~~~

At step 3 of iteration i >= 2 the guard is tested first. When WSR_i < WSR_(i-1) (1 - 2^-10),
WSR_i is not reported, NONMONOTONE is set and the job emits V_(i-1). Only when the guard passes,
and the threshold t is not zero, is convergence tested. When WSR_i - WSR_(i-1) <= t WSR_(i-1),
CONVERGED is set and the job emits V_i. Otherwise the job emits V_(I+1) after the iteration
limit I. The record therefore lists WSR_1 to WSR_n, where WSR_j always rates V_j. The emitted V
of a job that ran all I iterations is not rated by the block.

The reported multiplier is the mu that produced the emitted V. For an emitted start V it is zero
and START_V is set.

Multiplier search
~~~~~~~~~~~~~~~~~

A probe is infeasible when any pivot of A is at or below 2^-14 of that row's diagonal of A before
elimination, when its factorization, forward or back substitution produces a saturated value
anywhere (an element of a row, a pivot, a reciprocal, an element of Y or X, or a norm above the
largest finite wide value), whether or not that value reaches X, when p is above that value, or
when ||Y||_F^2 > 2^16 P. Nothing else makes a
probe infeasible.

Layer l is absent from a search when its diagonal B_ll is zero (exponent field 0). For every
probe of that search (probe 0, the rounds and the final probe) the row and column of A of an
absent layer are those of the identity, and its row of D is zero. Its rows of Y and X are then
zero, its pivot is one and never fails, and it adds nothing to ||Y||_F^2, ||X||_F^2, ||D||_F^2 or
tr(B). The bounds of step 2 are computed from this system, so ||D||_F^2 covers the present layers
only and the smallest diagonal of B is taken over the present rows. A single-stream user whose
layer is absent gets a zero column of V = G^H X. When every layer is absent, p(0) = 0, so probe 0
is feasible, mu = 0 and no rounds run.

1. Probe 0 runs at mu = 0. When it is feasible and p(0) <= P, mu = 0 and the search ends, after
   a second run of probe 0 when 0 < p(0) < 2^-64 P (Number formats).
2. Otherwise the bracket is set. The upper bound is mu_hi = ||D||_F^2 / (4P), lowered to
   tr(B) (sqrt(p(0)/P) - 1) when probe 0 was feasible and that is smaller. When probe 0 was
   infeasible, mu_hi is raised to 2^-13 of the largest diagonal element of B if that is larger,
   and MU0_INFEASIBLE is set. The lower bound is mu_lo = (p(0) - P) / (2 ||X_0||_F^2) when
   probe 0 was feasible. When probe 0 failed a pivot test, mu_lo is 2^-14 of the smallest
   diagonal element of B among the present rows up to and including the first failing row. When
   it was infeasible for another reason, mu_lo = 2^-24 tr(B). mu_lo is then clamped to at most
   mu_hi.
3. Each of R rounds places three probes at the quarter points of [mu_lo, mu_hi] measured in the
   wide bit pattern: with a and b the patterns of mu_lo and mu_hi as unsigned integers, the
   probes are at a + floor(q (b - a) / 4) for q = 1, 2, 3, and the three run together. An
   infeasible probe counts as p = +infinity. With probe 0 = mu_lo and probe 4 = mu_hi, the round
   keeps [probe q-1, probe q] for the smallest q from 1 to 3 with p(probe q) <= P, and
   [probe 3, mu_hi] when there is none.
4. After R rounds mu is the upper end of the bracket. When that is still the initial mu_hi, one
   more probe runs there. When the probe at the final mu is infeasible, SEARCH_FAIL is set, the
   job stops and emits V_i.

Outside the solver, reciprocals and square roots come from the reciprocal square root
(1/x = rsqrt(x)^2 for x > 0). The solver's pivot reciprocals follow the arithmetic rules above.

Verification tolerances
-----------------------

A top-level test compares a job's results with the reference model of this specification run in
float64, with G and V rounded to fp24 and B to the wide format where the block stores them.
Exact agreement is required for the status code and reason, the tag, the completion
order, and the write footprint. The invariants are checked exactly on every job: the power of
the emitted V (from its block-floating values) is at most P (1 + 2^-8), and no reported WSR falls
below its predecessor by more than 10^-3 relative. With the constraint active (final mu > 0) the
emitted power is at least 0.97 P.

The following may differ from the model within these bounds, because the block rounds at every
step and the search may choose a neighbouring quarter near a crossing:

.. list-table::
   :header-rows: 1

   * - quantity
     - tolerance
   * - WSR_j
     - 1% relative
   * - n and the bits NONMONOTONE, CONVERGED
     - those of a branch of the model (below)
   * - mu
     - 5% relative, or both zero, unless p is flat between the two values (below)
   * - emitted V
     - ||V - V_model||_F <= 0.05 ||V_model||_F
   * - column l of the emitted V
     - ||v_l - v_model,l|| <= 0.05 ||v_model,l|| + 2^-8 ||V_model||_F
   * - NUMERIC, MU0_INFEASIBLE, SEARCH_FAIL
     - exact for the directed cases that target them, free otherwise

The column rule holds each column to the tolerance of the whole V and adds 2^-8 of the norm of
the whole V, because the solve spreads part of the error of the strong users' columns over every
column. A column that holds 1% of the power has a norm of 0.1 ||V_model||_F, so its allowance is
8.9% of its own norm. Such a column fails when it is zeroed, when it is swapped with a column
that is not within 8.9% of it, or when it is scaled by a factor outside 0.91 to 1.09, although
the whole-matrix rule alone would let a scale error of up to 50% through.

When probe 0 of an iteration fails a pivot test and B has an eigenvalue at or below 2^-20 of its
largest, mu, V and the WSR values from that iteration on are not compared with the model. The
invariants and the stop rules on the block's own rates still hold.

Open decisions
~~~~~~~~~~~~~~

Some steps decide by comparing a rounded operand with a threshold. When the model's operand lies
within the rounding margin of that threshold given below, the float64 model cannot tell which
way the block goes, so the decision is open and either outcome is correct. A zero margin opens no
decision. The model reports
every open decision it meets and can run the job down either branch of each. The checker first
compares the block with the model's own run. When they differ, it tries runs of the model that
take the other branch at one or more open decisions, and the job passes when the block's results
match one of them within the tolerances above. Every branch is a complete run of the model, so
no value is ever accepted that the model did not compute. At most 256 branches are tried, those
whose sum-rates agree with the block's over the longest leading run first, and a job that matches
none of them fails.

The margins rest on one figure. G is held in fp24, so each of its elements carries a relative
error of up to 2^-16. The margins allow twice that, eta = 2^-15, to cover the wide rounding of B,
the solve and the norms as well, whose backward error is smaller by 2^4 or more. For a matrix W
of the model's run, ``e(W) = eta || |G|^T |W| ||_F`` and ``e'(W) = eta || |G| |W| ||_F`` bound
||dG^H W||_F and ||dG W||_F over every such change dG of G (``|.|`` taken element by element). Each
margin is the change of the operand that such a dG can cause, to first order in the solve and
exactly in the term dG dG^H. In a probe, X is the solution, V = G^H X, and A = B + mu I.

.. list-table::
   :header-rows: 1

   * - decision
     - operand and threshold
     - rounding margin
   * - absent layer l
     - ||g_l||^2, the float64 sum of row l of G, against 2^-126
     - 2M 2^-126, because the block's B_ll is zero whenever each of the 2M real products of its
       sum flushes on its own. An operand below 2^-126 is never open.
   * - pivot test of row j
     - d_j against 2^-14 a_jj
     - 2 ||G_j^H w|| e(w) + e(w)^2, where G_j holds rows 0 to j of G, w = [-A_j^-1 a_j; 1],
       A_j is the leading j x j block of A and a_j holds the first j elements of column j of A.
       A pivot at or below zero is never open.
   * - ||Y||^2 rule
     - ||Y||_F^2 against 2^16 P
     - 2 ||V||_F e(X) + e(X)^2
   * - p at or below P, in probe 0 and every probe of a round
     - p against P
     - 2 ||V||_F m + m^2, where m = e(X) + s e'(V) and s is the largest sqrt(lambda) /
       (lambda + mu) over the eigenvalues lambda of B restricted to the present layers, a
       negative one taken as zero (s is unbounded when lambda + mu = 0 for any of them)
   * - non-monotone guard
     - WSR_i - WSR_(i-1) (1 - 2^-10) against zero
     - 0.01 max(WSR_(i-1), WSR_i), the tolerance of WSR
   * - convergence test
     - t WSR_(i-1) - (WSR_i - WSR_(i-1)) against zero
     - 0.01 max(WSR_(i-1), WSR_i)

The saturation rule is never open. The guard and the convergence test change only which V is
emitted and how many rates are reported, not the iterations that follow. The model therefore
runs on past a stop to the iteration limit or a failed search, and both branches of these two
decisions are read from one run.

The final multiplier is not always determined. When the block's mu and the model's differ by
more than 5% and are not both zero, the model evaluates p at both values on the B, D and G of the
iteration that produced the emitted V. When both probes are feasible and the two values of p
differ by no more than the larger of their two margins from the table, mu is not compared. The
emitted V, its columns, its power and the WSR are compared as usual.

Latency
-------

The latency of a job is counted from the cycle the sequencer takes its descriptor from the queue
to the write response of its last write. The target for the large build at M = 64, K = 16,
N_k = 4, d_k = 1, I = 4, R = 6, with no AXI backpressure, is 32,000 cycles.

Jacobi engine
-------------

Uster-JEV is a block of its own beside the precoder: a Jacobi eigen-decomposition engine for
sounding covariance and beam reduction. Its top level is ``ust_jev``. It shares the precoder's
number formats, arithmetic rules, register conventions and AXI conventions, and nothing else:
its ports, registers, descriptor and memory layouts are its own and are specified in this
section. Everything said of the precoder above holds for the engine only where this section
refers to it.

One job decomposes one Hermitian positive semidefinite covariance R of size M x M, with
2 <= M <= 64. The engine loads R, runs one-sided cyclic Jacobi sweeps on its columns, and writes
all M eigenvalues in descending order, the B_out leading eigenvectors and a result record. Every
pass runs on the job's real M.

Engine constants
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - constant
     - value
   * - M_max, largest matrix size
     - 64
   * - rotation lanes
     - 16
   * - AXI4 data width (bits)
     - 256
   * - descriptor queue and completion FIFO depth
     - 16 each
   * - largest sweep limit
     - 15
   * - build id
     - 0x4a

Engine ports
~~~~~~~~~~~~

The ports of ``ust_jev`` carry the same names, widths and directions as those of ``ust_top`` in
the large build (``clk``, ``rst_n``, ``irq``, the AXI4-Lite slave ``s_axil_*`` with address 12
and data 32, and the AXI4 master ``m_axi_*`` with address 32, data 256 and id 4). The master
follows the precoder's rules: INCR bursts of full data width (``axsize`` = 5), at most 16 beats,
never crossing a 4 KB boundary, ID 0, ``axcache`` = 0011, ``axprot`` = 000, ``axlock`` = 0, write
strobes set for exactly the bytes defined below, and bytes whose strobe is off driven as zero. An
SLVERR or DECERR response on any beat of a command counts as an error of that command, which
still runs to its end (Ports).

Reset of the engine is the precoder's reset rule word for word: while ``rst_n`` is low every
ready and valid signal of both ports is held low and ``irq`` is low, reset is released inside the
engine two clock edges after ``rst_n`` rises, and the register port raises its ready signals one
cycle after the release. Reset empties the queue and the completion FIFO, clears every register
and drops the job in flight with no completion. A dropped job's eigenvectors, eigenvalues and
record may be partly written, and no byte outside those three areas is written. The column store
is not cleared; every job writes each column slice that it reads.

Engine registers
~~~~~~~~~~~~~~~~

The register map, access rules and collision outcomes are those of the precoder (the registers
section above), with these differences:

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x55534a45
     - identification, telling the engine from the precoder
   * - 0x004
     - ``BUILD``
     - RO
     - 0x10201040
     - [7:0] M_max (64), [15:8] rotation lanes (16), [23:16] AXI4 data width in bytes (32),
       [31:24] queue depth (16)
   * - 0x008
     - ``BUILD2``
     - RO
     - 0x00004a10
     - [7:0] completion FIFO depth (16), [15:8] build id (0x4a)
   * - 0x018
     - ``PUSH``
     - WO
     - 
     - descriptor address, refused with SLVERR when the queue already holds 16 entries or when
       bits [5:0] of the address are not zero
   * - 0x01c
     - ``QLEVEL``
     - RO
     - 0
     - [4:0] descriptors waiting in the queue, 0 to 16, not counting the job in flight

``CTRL`` (0x010), ``STATUS`` (0x014), ``COMP_STATUS`` (0x020), ``COMP_POP`` (0x024), ``IRQ_EN``
(0x028), ``IRQ_STATUS`` (0x02c) and ``ERROR`` (0x030) have the precoder's fields, with a
completion FIFO of 16 entries. The engine takes no job ahead of the one in flight, so clearing
``ENABLE`` lets only the running job finish. The collision outcomes listed for the precoder hold
with 16 in place of 32.

Engine jobs
~~~~~~~~~~~

A job is described by a descriptor of 64 bytes at a 64-byte aligned address. Software writes the
descriptor and R into memory and writes the descriptor address to ``PUSH``. The engine runs one
job at a time in queue order. For each job it reads the descriptor, validates it, reads R,
computes, writes the eigenvectors, then the eigenvalues, then the record, waits for every write
response, and then adds ``{tag, status}`` to the completion FIFO and sets ``IRQ_STATUS[0]``. The
descriptor of the next job is read only after that. Every descriptor pushed and not dropped by a
reset completes exactly once, in push order. When the completion FIFO is full the engine waits
before it retires the next job.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [6:0]
     - M, matrix size
   * - 0
     - [14:8]
     - B_max, most eigenvectors to emit
   * - 0
     - [19:16]
     - S, sweep limit
   * - 1
     - [15:0]
     - tag, returned in the completion and the record
   * - 2
     - 
     - f, energy fraction of the beam rule (wide), zero turns the rule off
   * - 3
     - 
     - tau, rotation threshold (wide)
   * - 4
     - 
     - R address
   * - 5
     - 
     - eigenvector address
   * - 6
     - 
     - eigenvalue address
   * - 7
     - 
     - record address

Words 8 to 15 and unlisted bits are ignored. The defaults of the accuracy campaign are S = 8 and
tau = 2^-16.

Engine validation
~~~~~~~~~~~~~~~~~

A descriptor that breaks a rule below is rejected with the lowest-numbered reason that applies.
Nothing more is read for it, nothing is computed, its record is written unless reason 9 applies,
and it retires in its turn. The next job is not disturbed.

.. list-table::
   :header-rows: 1

   * - reason
     - rule broken
   * - 1
     - 2 <= M <= 64
   * - 2
     - 1 <= B_max <= M
   * - 3
     - 1 <= S <= 15
   * - 4
     - f is zero (exponent field 0, whatever its sign and fraction), or positive, finite and at
       most 1 (sign 0, exponent 1 to 254, and the word at most 0x3f800000)
   * - 5
     - tau is zero, or positive and finite
   * - 6
     - R address 64-byte aligned
   * - 7
     - eigenvector address 64-byte aligned
   * - 8
     - eigenvalue address 64-byte aligned
   * - 9
     - record address 64-byte aligned; such a job retires through the completion FIFO only

Covariance and results in memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

R and the eigenvectors use the precoder's block-floating element (I in bits [15:0], Q in bits
[31:16], value (I + jQ) 2^(e - 15) with e the signed exponent byte of the row or column).

.. list-table::
   :header-rows: 1

   * - area
     - byte offset
     - contents
   * - R (M x M), at the R address
     - r
     - exponent of row r, for r = 0 to M-1
   * - 
     - 64 + 4 (r M + m)
     - element R[r, m]
   * - eigenvectors (M x B_out), at the eigenvector address
     - l
     - exponent of column l, for l = 0 to B_out-1
   * - 
     - 64 + 4 (l M + m)
     - element m of eigenvector l
   * - eigenvalues, at the eigenvalue address
     - 4 i
     - eigenvalue i (wide), for i = 0 to M-1
   * - record, at the record address
     - 4 w
     - record word w, for w = 0 to 15

The read of R covers the 64-byte exponent area and the elements up to and including the beat
that holds the last element byte: 64 + 32 ceil(4 M^2 / 32) bytes. Bytes read and not used are
ignored. The engine uses every element of R, both triangles included. The engine writes with strobes on bytes 0 to B_out-1
and 64 to 64 + 4 B_out M - 1 of the eigenvector area, bytes 0 to 4M-1 of the eigenvalue area and
the 64 bytes of the record, and on no other byte.

Engine record and status
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - contents
   * - 0
     - status word
   * - 1
     - [15:0] tag
   * - 2
     - e_max, the scale exponent, as a signed byte sign-extended to 32 bits
   * - 3
     - [3:0] sweeps run
   * - 4
     - [10:0] pairs rotated in the last sweep run
   * - 5
     - largest \|gamma\| / sqrt(alpha beta) over the pairs of the last sweep run (wide)
   * - 6
     - [6:0] B_out
   * - 7
     - fraction of the eigenvalue sum held by the B_out emitted eigenvalues (wide)
   * - 8 to 15
     - zero

Bits outside the listed fields read as zero. A job that never computes (REJECTED or READ_ERROR)
has a record whose words 2 to 15 are zero and whose status bits 16 to 19 are clear.

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - [3:0]
     - code
     - 0 OK, 1 REJECTED, 2 DESC_ERROR, 3 READ_ERROR, 4 WRITE_ERROR
   * - [15:8]
     - reason
     - reject reason, zero otherwise
   * - 16
     - CONVERGED
     - the last sweep run rotated no pair
   * - 17
     - NOT_CONVERGED
     - the sweep limit was reached and the last sweep rotated at least one pair
   * - 18
     - NOT_PSD
     - a diagonal element of R has a negative real part
   * - 19
     - RANK_DEFICIENT
     - an emitted eigenvector has a zero-norm column, and was emitted as zeros

Every job that computes has exactly one of CONVERGED and NOT_CONVERGED set.

.. list-table::
   :header-rows: 1

   * - event
     - outcome
     - status code
   * - any validation rule broken
     - nothing is read or computed, the record is written unless reason 9 applies
     - REJECTED
   * - error response while reading the descriptor
     - no record is written, the tag in the completion is zero
     - DESC_ERROR
   * - error response while reading R
     - nothing is computed, no eigenvector or eigenvalue is written, the record is written
     - READ_ERROR
   * - error response on an eigenvector or eigenvalue write
     - the remaining stores and the record are still written, with every field of the job
     - WRITE_ERROR
   * - error response on the record write
     - the completion carries WRITE_ERROR with reason 0 and the job's status bits, for every job,
       a REJECTED or READ_ERROR one included
     - WRITE_ERROR

Engine memory access order
~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine reads and writes memory in five commands per job, run one at a time in this order:
descriptor read (64 bytes), R read, eigenvector store (one beat holding the column exponents, or
two when B_out is above 32 as a burst of their own, then the elements from offset 64), eigenvalue
store, record write. A command is left out where the outcomes above say so. The engine issues the
bursts of each command in address order and ends a burst only at 16 beats, at a 4 KB boundary,
after the exponent beats of the eigenvector store, or at the end of the command. It issues the
next burst of its command while fewer than 8 are outstanding, and starts a command only after
every R beat or B response of the command before it has been received. The next job's descriptor
read is issued only after the completion of the job before it is in the FIFO.

Loading R
~~~~~~~~~

Let e_max be the largest row exponent among rows 0 to M-1 of R. The load forms the working matrix
A with column j equal to row j of R conjugated and scaled by 2^-e_max: element m of column j is
(I - jQ) 2^(e_j - e_max - 15), with e_j the exponent of row j, converted exactly to the wide
format, except that a part below 2^-126 in magnitude becomes zero. The imaginary part of every
diagonal element is taken as zero. NOT_PSD is set when the I of any diagonal element R[j, j] is
negative. Every part of A is at most 1 in magnitude. For Hermitian R, A is R scaled by 2^-e_max,
and the eigenvalues that the engine emits are those of A. Software multiplies them by 2^e_max
(record word 2).

Sweeps
~~~~~~

M' is M rounded up to even. For odd M, column M of A is a zero pad column. The engine runs
one-sided cyclic Jacobi on the columns a_0 to a_(M'-1).

A step rotates the M'/2 disjoint pairs of an arrangement of the column indices in a top row
t[0..P-1] and a bottom row b[0..P-1], P = M'/2, pair i being (p, q) = (t[i], b[i]). The first step
of the first sweep starts from t[i] = 2i, b[i] = 2i + 1. After each step the arrangement moves
as follows (all on the values before the move), for P >= 2:

- t[0] stays.
- t[1] takes b[0], and t[i] takes t[i-1] for 2 <= i <= P-1.
- b[P-1] takes t[P-1], and b[i] takes b[i+1] for 0 <= i <= P-2.

For P = 1 the single pair (0, 1) never moves. A sweep is M' - 1 steps, in which every pair of
distinct columns meets exactly once, and it ends with the arrangement it started from.

For a pair (p, q) the engine forms alpha = \|\|a_p\|\|^2, beta = \|\|a_q\|\|^2 and gamma = a_p^H a_q from
the columns as they stand at that step. The pair is rotated when \|gamma\|^2 > tau^2 alpha beta,
otherwise it is left as it is. A pair with the pad column is never rotated and never counted. A
rotation replaces the columns by

  a_p' = c a_p - conj(s) a_q,   a_q' = s a_p + c a_q

with c real and s complex. With d = beta - alpha, h = sqrt(d^2 + 4 \|gamma\|^2) and
q = 1 / sqrt(2 h (h + \|d\|)), the exact rotation is c = (h + \|d\|) q and s = sign(d) 2 q gamma,
with sign(0) = +1. It makes the new pair orthogonal, and its angle is at most pi/4. When
4 \|gamma\|^2 < 2^-24 d^2 the engine sets c to exactly one. The engine's c and s, formed in the
wide format from its rounded alpha, beta and gamma, obey these bounds:

- \|c^2 + \|s\|^2 - 1\| <= 2^-22 for every rotation,
- the mean of c^2 + \|s\|^2 - 1 over many rotations of random pairs is within 2^-25 of zero,
- c and each part of s are within 2^-21 of the exact values for the same alpha, beta and gamma,
  apart from the rule that sets c to one.

The threshold test and the rule that sets c to one are evaluated on the engine's wide alpha,
beta and gamma with the following values, each product and sum rounded once to 24 significant
bits at the extended exponent range, so that none of them flushes: g = Re(gamma)^2 + Im(gamma)^2
(both squares rounded, then their sum), t = tau^2, p = alpha beta and d = beta - alpha. The pair
is rotated when g > t p, and c is set to one when 4 g < 2^-24 d^2, both compared exactly. Near
either boundary the outcome follows these rounded values rather than the exact ones.

Each rotated element is formed in the wide format from products and sums rounded as the
arithmetic rules say. Elements at or above M are zero and stay zero.

The job stops after the first sweep that rotated no pair, with CONVERGED, or after sweep S,
with NOT_CONVERGED when sweep S rotated any pair and CONVERGED when it did not. The rotation
count and the largest ratio \|gamma\| / sqrt(alpha beta) in the record are those of the last sweep
run, over the pairs without the pad column (a pair with alpha or beta zero has ratio zero). The
ratio is within 2^-20 of its exact value for the engine's alpha, beta and gamma.

With tau = 0 every pair that is not exactly orthogonal rotates, and rounding keeps pairs
rotating, so the job runs to its sweep limit. The smallest useful threshold is about M 2^-24,
the rounding of gamma for an orthogonal pair (2^-18 at M = 64): below it some pairs keep
rotating until the limit.

Eigenvalues, ranking and the beam rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last sweep the engine recomputes alpha_c = \|\|a_c\|\|^2 of every column c < M from the
final columns (within 2^-20 of the exact sum of their stored elements, relative) and sets
sigma_c = sqrt(alpha_c), within 2 ulp. The columns are ranked by sigma_c in descending order,
equal values by ascending column index, and eigenvalue i is the sigma of rank i. For positive
semidefinite R these are the eigenvalues of A. For an indefinite or non-Hermitian R the engine
still runs to its end and returns the singular values and left singular vectors of R^H (scaled),
and NOT_PSD tells software which case it was when a diagonal is negative.

The number of emitted eigenvectors B_out is B_max when f is zero. Otherwise, with S_b the sum of
the b largest eigenvalues, accumulated in rank order in the wide format, B_out is the smallest b
from 1 to B_max for which S_b >= f S_M, where f S_M is one rounded product, or B_max when there is
none. Record word 7 is S_(B_out) / S_M within 4 ulp, or zero when S_M is zero.

Eigenvector l is the column of rank l scaled by 1/sigma: each part is the wide product of the
stored part and the engine's 1/sigma (within 2 ulp of 1/sqrt(alpha_c)), rounded once. A column
whose sigma is zero is emitted as zeros with exponent zero and sets RANK_DEFICIENT. The column is
converted to block-floating form by the precoder's rule for V: with E_max the largest biased
exponent among the parts of the scaled column, its exponent is E_max - 126 and each part becomes
round-to-nearest-even(x 2^(15 - e)), saturated to -32768 to 32767.

Engine accuracy
~~~~~~~~~~~~~~~

For a positive semidefinite R loaded as above, run with S = 8 and tau = 2^-16, and compared with
scipy.linalg.eigh of the loaded A in float64, every job meets these bounds:

- every eigenvalue within 2^-14 lambda_max of the matching \|lambda\| from eigh,
- eigenvalues non-increasing,
- the emitted eigenvectors E, taken back from block-floating form, orthonormal: every entry of
  E^H E - I within 2^-11,
- tr(E^H A E) at least (1 - 2^-12) times the sum of the B_out largest eigenvalues from eigh,
- CONVERGED set.

For an indefinite or non-Hermitian R no bound is promised on the singular values and vectors
that the engine returns.

Engine performance
~~~~~~~~~~~~~~~~~~

With no backpressure, a job at M = 64, S = 8, tau = 0, B_max = 16 and f = 0 takes at most 75,000
cycles from its descriptor AR handshake to the B response of its record write, and the same job
at M = 32 at most 24,000 cycles. Over the sweeps of the M = 64 job the rotation lanes are busy at
least 90% of the cycles.
