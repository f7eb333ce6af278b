Perseus-NPU interface specification
===================================

Perseus-NPU computes one decode-phase projection per job,

.. math::

   y[t][n] = \sum_k W[n][k] \, x[t][k]

where W is a ternary matrix of N rows and K columns read once from memory as
a packed stream, x holds B tokens of BF16 activations and y holds B tokens of
BF16 outputs. Software places 64-byte job descriptors in a ring in memory and
writes the ring head register. The engine fetches each descriptor, checks it,
reads the activations and the weight stream, writes the outputs and then a
completion record over the descriptor, and raises its interrupt when asked to.

This document is what a user or a testbench sees at the ports and registers.
Everything needed to predict every port transfer, memory byte and register
value is given here, except where an order is stated to be free.

Ports and parameters
--------------------

The block has one clock and one asynchronous active-low reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axil_*``
     - subordinate
     - 12-bit address, 32-bit data
     - AXI4-Lite registers
   * - ``m_axi_w_*``
     - manager
     - ADDR_W address, 512-bit data, 2-bit ID
     - weight stream, read channels only
   * - ``m_axi_d_*``
     - manager
     - ADDR_W address, 512-bit data, 1-bit ID
     - descriptors, activations, outputs, completion records
   * - ``irq``
     - out
     - 1
     - level interrupt

The AXI signal names follow the AXI specification with the prefix given
(``m_axi_w_arvalid``, ``m_axi_d_wstrb``, ``s_axil_bresp``). ``m_axi_w`` has
the AR and R channels only. AXI4-Lite ``*prot`` inputs are ignored. No AXI
manager port drives LOCK, CACHE, PROT, QOS or REGION.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``BUILD_R``
     - 0, 1
     - 0 builds D (symmetric ternary), 1 builds R (affine ternary with
       residuals)
   * - ``LANES``
     - 96, 24
     - table lookups per cycle
   * - ``ADDR_W``
     - 40
     - AXI address width

Every AXI manager transfer is an INCR burst of 64-byte beats
(``AxSIZE`` = 6) that does not cross a 4 KiB boundary. Weight bursts also do
not cross a 1 KiB boundary. Weight and activation reads take at most 16 beats
a burst, output writes at most 8 (one token's outputs of a row block, split
where they cross 4 KiB), and descriptor reads and record writes one beat.

AXI IDs
~~~~~~~

``m_axi_w`` uses read IDs 0 to 3. Responses with different IDs may return in
any order and may interleave beat by beat. Responses with one ID return in
request order, as AXI requires.

``m_axi_d`` uses ID 0 for descriptor reads and completion record writes, and
ID 1 for activation reads and output writes. The engine holds ``RREADY`` and
``BREADY`` high on both managers whenever it is out of reset, because every
reader reserves room for its data before it sends a request.

Registers
---------

Every register is 32 bits at a 4-byte aligned offset, and address bits 1:0 are
not decoded. Reads and writes of an unmapped offset answer SLVERR, and a write
to a read-only register answers SLVERR and changes nothing. Write strobes are
honoured per byte on read-write registers. Bits outside the listed fields read
0 and ignore writes. Reset values are zero unless given.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x50525331
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - BUILD
     - RO
     - [0] BUILD_R, [15:8] LANES, [23:16] ADDR_W
   * - 0x010
     - CTRL
     - RW
     - [0] ENABLE. [1] RESUME, write 1 to resume a halted ring, reads 0
   * - 0x014
     - STATUS
     - RO
     - [0] BUSY, [1] HALTED
   * - 0x020
     - RING_BASE_LO
     - RW
     - [31:6] ring base address bits 31:6, [5:0] read 0
   * - 0x024
     - RING_BASE_HI
     - RW
     - [ADDR_W-33:0] ring base address bits ADDR_W-1:32, upper bits read 0
   * - 0x028
     - RING_SIZE
     - RW
     - [15:0] number of descriptor slots, 0 meaning 65,536
   * - 0x02C
     - RING_HEAD
     - RW
     - [15:0] index of the slot after the last descriptor software has
       written (doorbell)
   * - 0x030
     - RING_TAIL
     - RO
     - [15:0] index of the next descriptor the engine will fetch
   * - 0x034
     - RING_DONE
     - RO
     - [15:0] index of the slot after the last completion record written
   * - 0x040
     - IRQ_STATUS
     - RW1C
     - [0] DONE, [1] ERROR
   * - 0x044
     - IRQ_ENABLE
     - RW
     - [1:0] enables of the IRQ_STATUS bits
   * - 0x050
     - ERR_CODE
     - RO
     - [7:0] code of the last error
   * - 0x054
     - ERR_LOC_LO
     - RO
     - location of the last error, bits 31:0
   * - 0x058
     - ERR_LOC_HI
     - RO
     - location of the last error, bits 63:32
   * - 0x05C
     - ERR_JOB
     - RO
     - [15:0] ring index of the failing descriptor

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. BUSY is
high while RING_DONE differs from RING_HEAD, including while the ring is
halted or disabled with descriptors pending.

Ring
----

Descriptor slot i lies at ``RING_BASE + 64 * i``. Indices run from 0 to
RING_SIZE - 1 and then wrap to 0. The ring holds pending descriptors from
RING_DONE up to, but not including, RING_HEAD, so it is empty when they are
equal. Software must keep one slot free and must not write a slot between
RING_DONE and RING_HEAD.

While CTRL.ENABLE is 1 and the ring is not halted, the engine fetches every
descriptor from RING_TAIL up to RING_HEAD. It reads one descriptor at a time
and only into a free job slot, and it has two, so at most two jobs are held:
the oldest one not yet completed and the one after it. No descriptor is
fetched while a held job has an error. Jobs complete and their records are
written strictly in ring order. RING_TAIL advances past a slot when the engine
decides to read its descriptor, which can be before the read reaches
``m_axi_d``, behind activation reads. Clearing ENABLE stops the fetch of
descriptors that RING_TAIL has not passed. A descriptor that it has passed is
still read and run.

Writes to RING_BASE_LO, RING_BASE_HI and RING_SIZE are accepted only while
BUSY is 0. Such a write also sets RING_HEAD, RING_TAIL and RING_DONE to 0.
A write while BUSY is 1 answers SLVERR and changes nothing. A write to
RING_HEAD whose bits 15:0 are at or past RING_SIZE answers SLVERR and changes
nothing.

Descriptor
----------

A descriptor is 64 bytes, little-endian.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
     - Legal values
   * - 0x00
     - 1
     - BATCH
     - 1 to 8 tokens
   * - 0x01
     - 1
     - PACKING
     - 0 two-bit, 1 five-trit, 2 three-of-four
   * - 0x02
     - 1
     - SCALE
     - 0 per tensor, 1 per row, 2 per row and 128-element group
   * - 0x03
     - 1
     - FLAGS
     - [0] IRQ, [1] FENCE, [2] AFFINE, [3] RESIDUALS, [7:4] zero
   * - 0x04
     - 4
     - N
     - 1 to 65,536 rows
   * - 0x08
     - 4
     - K
     - 128 to 32,768 columns
   * - 0x0C
     - 4
     - TAG
     - any, copied into the completion record
   * - 0x10
     - 8
     - W_ADDR
     - weight stream address, 64-byte aligned, below 2^ADDR_W
   * - 0x18
     - 4
     - W_LEN
     - weight stream length in bytes, a nonzero multiple of 64
   * - 0x1C
     - 4
     - reserved
     - zero
   * - 0x20
     - 8
     - X_ADDR
     - address of token 0's activations, 64-byte aligned, below 2^ADDR_W
   * - 0x28
     - 4
     - X_STRIDE
     - bytes from one token's activations to the next, a multiple of 64
   * - 0x2C
     - 4
     - Y_STRIDE
     - bytes from one token's outputs to the next, a multiple of 64
   * - 0x30
     - 8
     - Y_ADDR
     - address of token 0's outputs, 64-byte aligned, below 2^ADDR_W
   * - 0x38
     - 8
     - reserved
     - zero

The engine checks the fields in ascending offset order and reports the first
that fails, with its error code and the field's byte offset as the location.
The checks, in that order, are:

- BATCH outside 1 to 8 (code 0x02 at 0x00), PACKING above 2 (0x06 at 0x01),
  SCALE above 2 (0x07 at 0x02), FLAGS bits 7:4 set or AFFINE or RESIDUALS set
  in build D (0x08 at 0x03).
- N outside 1 to 65,536 (0x03 at 0x04), K outside 128 to 32,768 (0x04 at
  0x08), then BATCH * K above 65,536 (0x05 at 0x08).
- W_ADDR not aligned or not below 2^ADDR_W (0x09 at 0x10), W_LEN zero or not
  a multiple of 64 (0x0A at 0x18), reserved bytes 0x1C to 0x1F nonzero (0x0F
  at 0x1C).
- X_ADDR not aligned or not below 2^ADDR_W (0x0B at 0x20). X_STRIDE not a
  multiple of 64, or, when BATCH is above 1, below 2K rounded up to a
  multiple of 64 (0x0C at 0x28). Y_STRIDE likewise against 2N (0x0E at 0x2C).
  Y_ADDR not aligned or not below 2^ADDR_W (0x0D at 0x30). Reserved bytes
  0x38 to 0x3F nonzero (0x0F at 0x38).

The engine does not check that a region stays below 2^ADDR_W past its start,
and addresses wrap modulo 2^ADDR_W. Regions may overlap only as the ordering
section allows.

FENCE makes the job wait until every earlier job has completed before it reads
its activations. AFFINE and RESIDUALS select the build R metadata described
under the weight stream.

Completion record
-----------------

When a job ends, the engine writes one 64-byte record over the job's own
descriptor slot, in one beat with every strobe set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 4
     - STATUS: [7:0] error code, 0 for success, [31] set
   * - 0x04
     - 4
     - TAG from the descriptor
   * - 0x08
     - 8
     - error location, 0 for success
   * - 0x10
     - 48
     - zero

The record of a successful job is written after every output write of the job
has received its response. When the record's own write response returns,
RING_DONE advances past the slot, and IRQ_STATUS.DONE is set if the job
succeeded and its IRQ flag was set. An error record sets IRQ_STATUS.ERROR
alone.

Activations
-----------

Token t's K activations are BF16 values at ``X_ADDR + t * X_STRIDE``, value k
at byte offset 2k, little-endian. The engine reads whole 64-byte beats and
ignores the bytes of the last beat past 2K. It reads each token twice, in
token order: once to find the absolute maximum and once to quantize.

Outputs
-------

Output (t, n) is a BF16 value at ``Y_ADDR + t * Y_STRIDE + 2n``. The engine
writes full 64-byte beats whose strobes cover exactly the output bytes, so
bytes of a beat that hold no output of the job are never changed.

Weight stream
-------------

The stream of a job is W_LEN bytes from W_ADDR, and weight reads stay within
them, also when the stream is shorter or longer than its layout. It is a
sequence of tiles, and each tile is a metadata part followed by a weight part.
Each part, and each sub-part of the metadata part, starts on a beat boundary
and takes a whole number of beats, possibly zero. Bytes are little-endian
within a beat, and bit i of a beat is bit i mod 8 of byte floor(i / 8).

Tiles
~~~~~

The rows are cut into row blocks of 256 and K into slices of 384. The tiles
follow row block by row block, and within a row block slice by slice in
ascending K. For row block b and slice s:

- rows = min(256, N - 256b), the rows 256b to 256b + rows - 1,
- k0 = 384s and kw = min(384, K - k0),
- G = ceil(kw / 4) groups of four weights per row,
- C = ceil(kw / 128) scale groups per row (per row and group scaling only).

The first tile of the job is (0, 0). The last slice of a row block is
s = ceil(K / 384) - 1.

Metadata part
~~~~~~~~~~~~~

The metadata part holds, in this order, the scales, then in build R the
offsets if AFFINE is set, then the residuals if RESIDUALS is set.

.. list-table::
   :header-rows: 1

   * - SCALE
     - Tiles that carry scales
     - Entries S in such a tile
     - Entry of row r and group c
   * - per tensor
     - the job's first tile
     - 1
     - 0
   * - per row
     - the last slice of each row block
     - rows
     - r
   * - per row and group
     - every tile
     - rows * C
     - r * C + c

Scale entry i is a BF16 value in bits 16j + 15 to 16j of beat floor(i / 32),
with j = i mod 32. The scale sub-part takes ceil(S / 32) beats. The offset
sub-part uses the same entries, as signed 8-bit values with 6 fraction bits,
entry i in byte i mod 64 of beat floor(i / 64), ceil(S / 64) beats. Group c of
a row covers the row's elements k0 + 128c to k0 + 128c + 127 that are below K,
so the last group of a row may be shorter than 128, and its scale index in the
row is floor(k / 128) for any element k.

A residual sub-part is present in every tile when RESIDUALS is set. It holds
four entries per row, seven rows to a beat: row r lies in beat floor(r / 7),
and its entry e (0 to 3) takes bits 68m + 17e + 16 to 68m + 17e with
m = r mod 7. Bits 8:0 of an entry are the element index within the slice and
bits 16:9 are an E4M3 value. An entry whose value byte is 0x00 is empty, and
its index is not checked. Bits 511:476 of a residual beat are ignored.

A scale or residual sub-part may end in a partly filled beat. Entries past the
last are padding, which is ignored and never checked.

Weight part
~~~~~~~~~~~

The weight part holds the tile's rows in order, and each row holds its G
groups in ascending K. Group g of row r is group number i = r * G + g of the
part. Groups fill beats in order, GPB groups to a beat, and never straddle a
beat, so the part takes ceil(rows * G / GPB) beats. Padding groups after the
last are ignored and never checked.

Within a group, trit j (0 to 3) is the weight of element k0 + 4g + j. A group
that runs past kw holds padding trits, which must be legal codes and are
multiplied by zero.

.. list-table::
   :header-rows: 1

   * - PACKING
     - GPB
     - Coding of group p of a beat
   * - 0 two-bit
     - 64
     - trit j in bits 8p + 2j + 1 to 8p + 2j, code = trit + 1, code 3 illegal
   * - 1 five-trit
     - 80
     - trit m = 4p + j of the beat is digit m mod 5 of byte floor(m / 5),
       where byte = sum of (t_i + 1) * 3^i for i = 0 to 4, bytes 243 to 255
       illegal
   * - 2 three-of-four
     - 96
     - a 5-bit code in bits 64w + 5u + 4 to 64w + 5u of the beat, with
       w = floor(p / 12) and u = p mod 12. Bits 63:60 of each 64-bit word are
       ignored

A three-of-four code c has exactly one zero trit, at position c[1:0]. The
three nonzero trits follow in ascending position, and bit c[2 + m] gives the
sign of the m-th of them (1 for -1, 0 for +1). All 32 codes are legal.

The stream length must equal the sum of the parts of all tiles. A stream
that ends early or runs long is an error.

Numerics
--------

Notation: RNE_p(v) rounds the real number v to p significant bits, to nearest
with ties to even, with an unbounded exponent. Every intermediate value is
therefore exact up to its stated rounding and never overflows or underflows.

Activation quantization
~~~~~~~~~~~~~~~~~~~~~~~

For each token:

- Subnormal BF16 inputs (exponent field 0) count as zero, of either sign.
  NaN or infinity aborts the job.
- absmax is the largest \|x\| over the token's K values.
- If absmax is zero, every q is zero and the activation scale is zero.
- Otherwise inv = RNE_24(127 / absmax), and for every value
  q = clamp(round_half_even(x * inv), -127, 127), where x * inv is the exact
  product. -128 never occurs.
- The activation scale is as = RNE_24(absmax * c) with c = RNE_24(1 / 127).

Integer sums
~~~~~~~~~~~~

The decoded trits W[n][k] and the quantized activations give the exact
integer A[t][n] = sum over k of W[n][k] * q[t][k], and for per-group scaling
the exact partials P[t][n][g] over the elements of scale group g.
\|A\| stays below 2^22 within the stated ranges.

Dequantization (build D)
~~~~~~~~~~~~~~~~~~~~~~~~

A BF16 weight scale ws that is subnormal counts as a zero of its own sign. A NaN or infinite
weight scale aborts the job. Products and sums of zero follow IEEE 754 sign
rules, and the integer zero converts to +0.

- Per tensor and per row: y = BF16(RNE_24(RNE_24(A * ws) * as)).
- Per row and group: the sum acc starts at +0. For each group g of the row in
  ascending K, acc = RNE_61(acc + P_g * ws_g), where the product is exact.
  Finally y = BF16(RNE_24(RNE_24(acc) * as)).

The 61-bit sum holds every partial sum that a float64 sum of the same terms
in the same order holds exactly, so wherever that float64 sum is exact, acc
is exact too.

Build R weights
~~~~~~~~~~~~~~~

In build R the weight of row n at element k is ws * (W[n][k] + o + rho), with
ws and o the scale and offset entries whose span holds (n, k), and rho the
sum of the residual values of row n that point at k.

- o is the signed 8-bit offset entry divided by 64 (-2 to +1.984375). It is 0
  when AFFINE is clear.
- A residual entry of row r in the tile of slice s with index i and a
  nonempty value points at element k = 384s + i. Its value is the E4M3
  number of the entry's value byte: sign bit 7, exponent bits 6:3 with bias
  7, mantissa bits 2:0, subnormal (m * 2^-9) for exponent 0, largest
  magnitude 448. S.1111.111 is NaN, and E4M3 has no infinity. 0x80 is a
  nonempty entry of value -0.
- An index from kw to 383 points into the padded tail of the slice and adds
  exactly zero. Two entries of a row may point at one element, and both add.
- rho is 0 when RESIDUALS is clear.

The exact sums are fixed-point values with 9 fraction bits:

- Per row and group, P_g = sum over the elements k of span g of
  (W[n][k] + o_g + rho_k) * q[k], with o_g the span's offset.
- Per row, A = sum over k < K of (W[n][k] + o_n + rho_k) * q[k], with o_n the
  row's offset, so the offset term is o_n * S, where S is the sum of the
  token's q values.
- Per tensor, A is the same with the job's single offset.

With AFFINE and RESIDUALS both clear, build R gives the same outputs as
build D. Within the stated ranges \|A\| and \|P_g\| stay below 2^25, so a 40-bit
accumulator with 9 fraction bits cannot overflow.

Dequantization (build R)
~~~~~~~~~~~~~~~~~~~~~~~~

A per-group product P_g * ws_g has at most 42 significant bits, because
\|P_g\| is below 2^25 with 9 fraction bits, so it enters the sum exactly as in
build D. Per tensor and per row, y = BF16(RNE_24(RNE_24(A * ws) * as)) as in
build D, with A the exact fixed-point row sum.

BF16(v) rounds to the BF16 format to nearest with ties to even: 8 significant
bits for magnitudes from 2^-126, a fixed quantum of 2^-133 below that
(gradual underflow), and infinity for magnitudes that round to 2^128 or more.
A value that rounds to zero keeps its sign.

Errors
------

The job's logical order is the descriptor, then the activations token by
token, then the weight stream in stream order, with each row block's output
writes placed after the last beat of its last tile. Each token's absmax
reads, in address order, rank before its quantize reads, in address order, so
a NaN that the absmax read finds in beat 5 ranks before an error response on
the quantize read of beat 0 of the same token. The engine reports the first
error in that order.

.. list-table::
   :header-rows: 1

   * - Code
     - Error
     - Location
   * - 0x01
     - AXI error response on the descriptor read
     - descriptor address
   * - 0x02 to 0x0F
     - descriptor field check, see the descriptor section
     - field offset
   * - 0x10
     - AXI error response on an activation read
     - beat address
   * - 0x11
     - NaN or infinite activation
     - byte address of the value
   * - 0x20
     - AXI error response on a weight beat
     - beat address
   * - 0x21
     - illegal weight code
     - byte address holding the code
   * - 0x22
     - stream shorter than its layout
     - W_ADDR + W_LEN
   * - 0x23
     - stream longer than its layout
     - W_ADDR + layout length
   * - 0x24
     - NaN or infinite weight scale
     - byte address of the scale
   * - 0x25
     - residual index of 384 or more
     - byte address of the byte holding the entry's bit 0
   * - 0x26
     - E4M3 NaN residual
     - as for 0x25
   * - 0x30
     - AXI error response on an output write
     - address of the burst
   * - 0x31
     - AXI error response on a completion record write
     - record address

An AXI error response is SLVERR or DECERR. No access of the engine is
exclusive, so EXOKAY from a peer breaks the protocol. The activation reader
and the record writer take it as an error response, and the descriptor
reader, the weight reader and the output writer as OKAY.

Within one weight or activation beat an error response ranks before any
content of the beat. Within a beat, codes rank by byte address. A five-trit
byte is checked when it holds a trit of a group of the part, even if its
other trits are padding. A residual entry with both an index of 384 or more
and a NaN value reports code 0x25. A stream longer than its
layout is found after the last tile, so the last row block is not written. A
stream shorter than its layout is found at its first missing beat, so a row
block whose tiles the stream holds whole is written.

Outcome of an error:

- Every row block before the error is computed, written and acknowledged,
  and nothing after it is written.
- An error in a job found while an earlier job runs waits until the earlier
  job completes normally.
- The engine stops the failing job and every later job, lets every AXI
  transaction it has issued finish, and frees every resource those jobs held.
  Reads of the failing and later jobs can still be issued until the stop, and
  their data is discarded.
- It then writes the error record over the failing job's slot (except for
  code 0x31), sets ERR_CODE, ERR_LOC and ERR_JOB, sets RING_DONE and
  RING_TAIL to the slot after the failing one, and sets STATUS.HALTED and
  IRQ_STATUS.ERROR.
- The record of a descriptor read error (code 0x01) carries TAG 0, because
  the descriptor was never read. If the error record's own write answers an
  error, the registers report code 0x31 at the record address instead.
- Writing CTRL.RESUME then clears HALTED and the engine continues from the
  next descriptor. RESUME written while not halted has no effect.

Ordering
--------

- Output writes of a row block are issued only after the decoder has accepted
  the block's whole last tile without error, every activation of the job has
  been checked, and every earlier row block of this and earlier jobs has
  received all its write responses. So memory never holds an output from
  past the first error, and outputs of different jobs to one address land in
  job order.
- A completion record is written after all its job's output responses, and
  records are written in ring order. The interrupt follows the record's
  write response. A job's output writes are issued only after the record of
  the job before it has received its response, so a failed record write
  leaves no output of a later job written.
- Every job may read its weights before earlier jobs finish, FENCE or not,
  and a job without FENCE its activations too. Software may place a job's
  activations in an earlier job's outputs only with FENCE. Without it, the
  activation values read are unspecified. Weights, descriptors and ring slots
  must not overlap any output.
- The order of output write bursts within a row block, their lengths, and the
  order of reads between the ports are free.

Registers meeting in one cycle
------------------------------

- A register read and a register write arriving together are served write
  first, so the read returns the new value, unless the write waits behind an
  earlier write's response held by a low ``BREADY``. A read never waits for
  ``BREADY``, so such a write is served after the read, and the read returns
  the value before it.
- A hardware set and a software clear of the same IRQ_STATUS bit in one
  cycle leave the bit set.
- A RING_HEAD write is seen by the sequencer by the time its write response
  is sent, so no doorbell is lost.
- RESUME written while not halted is ignored. Writing RING_HEAD while halted
  is accepted, and the new descriptors are fetched after RESUME.

Reset
-----

rst_n resets the whole block. It is asserted asynchronously and released
through a two-stage synchronizer, so the block leaves reset on the second
rising edge of ``clk`` after rst_n rises and its ready outputs rise on the
third. Until then every ready and valid output is low, so no port accepts a
transfer. The AXI peers share the reset, so a reset with transactions
outstanding resets them too, and the first job after reset
sees nothing of the old traffic. Registers return to their reset values, so
the ring must be set up again. The first register access may be sent in the
first cycle after rst_n rises and is accepted once the synchronizer releases
the block.
