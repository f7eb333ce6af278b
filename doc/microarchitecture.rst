Perseus-NPU microarchitecture
=============================

This note gives the units inside ``prs_top`` and the streams between them.
What is seen at the block's ports is in the interface specification, and the
shared widths, codes and field positions are in ``rtl/include``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Folder
     - Top module
     - Job
   * - Registers and sequencer
     - ``rtl/seq``
     - ``prs_reg``, ``prs_seq``, ``prs_seq_dport``
     - AXI4-Lite registers, ring fetch, descriptor checks, two job slots,
       tiling, row block commits, completion and error records, interrupt,
       ``m_axi_d`` arbiter
   * - Weight fetch
     - ``rtl/wf``
     - ``prs_wf``
     - bursts on ``m_axi_w``, reorder buffer, in-order beat stream
   * - Weight decoder
     - ``rtl/dec``
     - ``prs_dec``
     - metadata split and checks, code decode and checks, gearbox into lane
       rows
   * - Activation unit
     - ``rtl/act``
     - ``prs_act``
     - absmax and quantize passes, scratchpad, per-token scales and sums
   * - Table builder
     - ``rtl/tbl``
     - ``prs_tbl``
     - table of each pass into the array's spare bank
   * - Lookup-accumulate array
     - ``rtl/lut``
     - ``prs_lut``
     - tile buffer, lookups, adder trees, row accumulators, spans
   * - Correction (build R)
     - ``rtl/cor``
     - ``prs_cor``
     - offset and residual terms in fixed point
   * - Dequantize and write-back
     - ``rtl/dq``
     - ``prs_dq``
     - floating-point scaling, output buffer, output writes
   * - Wrappers
     - ``rtl/common``
     - ``prs_ram_sp``, ``prs_ram_sp_keep``, ``prs_entry_store``,
       ``prs_clk_gate``, ``prs_gated_reg``, ``prs_gated_fifo``,
       ``prs_sync_rst``, ``prs_fifo``
     - RAM, RAM with a held read word, two-bank entry store, clock gate,
       gated register, FIFO of gated registers, reset synchronizer, FIFO

Every unit uses ``clk`` and the synchronized reset ``rst_n``. Signals leaving
a unit carry the unit prefix (``prs_wf_valid``). Every stream is valid/ready
with a registered valid and data, except the pulse interfaces named below,
whose receiver always accepts.

A RAM macro's read port is defined only in the cycle after a read. Readers
that use a word on a later cycle instantiate ``prs_ram_sp_keep`` instead of
``prs_ram_sp``. It has the same ports plus ``rst_n``, and its ``rdata`` holds
the last word read until the next read. A flag set in the cycle after a read
selects the macro's output in that cycle, and a ``prs_gated_reg`` loaded on
the same flag supplies the word on every later cycle, so the held word adds
no cycle of latency. A write does not replace the held word. The beat buffer
of the activation unit, the offset and residual stores of the correction
unit, and the scale store and output buffer of dequantize use it. The pair
store of dequantize holds its word in a ``prs_gated_reg`` of its own instead,
because a straddling operation takes its upper rows from the read in flight
and its lower rows from the word read before, in the same cycle.

Job slots and commands
----------------------

The sequencer holds up to two jobs, in slots 0 and 1, and exports their
records as ``prs_seq_job_info[2*PRS_JI_W-1:0]`` (slot s in bits
``s*PRS_JI_W`` upward, fields in ``prs_cmd.vh``). A slot's record is stable
from the command that starts the job until the job's completion record is
written. Units read job fields from it by the slot number of a command.
The sequencer writes a record only into a slot it has taken for a descriptor
and not yet loaded, and the slot is released when the completion record's
write is acknowledged. Its bound checker asserts both (``a_capture_allocated``
and ``a_record_holds``, which requires the record to hold while the slot is
loaded).

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Payload
   * - ``prs_seq_wf_*``
     - seq to wf
     - slot, once per job
   * - ``prs_seq_act_*``
     - seq to act
     - slot, once per job, after FENCE has been met
   * - ``prs_seq_tc_dec_*``, ``_tbl_``, ``_lut_``, ``_dq_``, ``_cor_``
     - seq to each unit (``_cor_`` in build R only)
     - tile command ``[PRS_TC_W-1:0]``, in stream order

The tiler pushes one tile command into all consumer queues in the same
cycle, when all have room. The queues share one store of eight commands, and
each keeps its own read pointer and level. Tile fields follow the tiling of
the interface specification. ``ms_beats``, ``mo_beats``, ``mr_beats`` and
``wt_beats`` are the beats of the four parts of the tile, and ``lrows`` is the
number of lane rows (``rows`` unpacked, ``ceil(rows / 3)`` packed), so no unit
divides.

Status back to the sequencer (pulses):

.. list-table::
   :header-rows: 1

   * - Pulse
     - Payload
     - When
   * - ``prs_act_st_*``
     - slot, code, location
     - once per job: code 0 after both passes of every token have been
       checked, or the first activation error
   * - ``prs_dec_st_*``
     - slot, code, location
     - once per tile after its last beat (for the job's last tile, after the
       length check), or at the first error, after which the decoder stops
   * - ``prs_dq_st_*``
     - slot, code, location
     - once per row block, after all its write responses

``prs_seq_commit`` (pulse) allows ``prs_dq`` to write the next row block in
order. The sequencer commits a row block when its job's activations passed,
its last tile passed the decoder, and the previous row block's status came
back without error.

Flush
-----

After an error, and once every earlier row block and job has finished, the
sequencer raises ``prs_seq_flush_req``. The weight fetch, activation unit and
dequantize then issue no new AXI request, keep accepting responses and discard
read data. Each reports ``prs_<unit>_idle`` once nothing it issued is
outstanding and no write burst is half sent. When all three are idle, the
descriptor fetch is idle and no committed row block still waits for its
status, the sequencer pulses ``prs_seq_flush`` for one cycle, and every unit
returns its control state to the reset values. No job is then in flight, so
every resource is free.

Data streams
------------

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Payload
   * - ``prs_wf_*``
     - wf to dec
     - 512-bit beat, RRESP (SLVERR for either error response), slot,
       ``last`` on the job's final beat
   * - ``prs_dec_lr_*``
     - dec to lut
     - 768-bit lane row, 96 groups, ``lrows`` per tile
   * - ``prs_dec_sc_*``
     - dec to dq
     - scale beat as in the stream, ``ms_beats`` per tile
   * - ``prs_dec_of_*``, ``prs_dec_rs_*``
     - dec to cor
     - offset and residual beats, ``mo_beats`` and ``mr_beats`` per tile
   * - ``prs_tbl_tw_*``
     - tbl to lut
     - table write (pulse): lane, replicate, entries 1 to 40
   * - ``prs_tbl_tdone``, ``prs_lut_trel``
     - tbl to lut, lut to tbl
     - a table is complete, a bank is released (pulses)
   * - ``prs_tbl_sp_rd_*``, ``prs_act_sp_rd_data``
     - tbl to act, act to tbl
     - scratchpad read: 16-bit byte address, 32 bytes from it two cycles
       later (always accepted)
   * - ``prs_tbl_free_*``
     - tbl to act
     - bytes freed in the scratchpad (pulse)
   * - ``prs_lut_sp_*``, ``prs_dq_credit``
     - lut to dq, dq to lut
     - span bundles (pulse, credit controlled), one credit per bundle freed
   * - ``prs_act_base``, ``prs_act_tokens``
     - act to tbl
     - per job slot: scratchpad base (16 bits), complete tokens (4 bits)
   * - ``prs_act_absmax``
     - act to dq
     - per job slot and token: absmax as BF16 bits, sign 0 (16 bits)
   * - ``prs_act_tsum``
     - act to cor
     - per job slot and token: sum of q (24 bits, no reset)

The last three rows are levels held per job slot, with no valid or ready.

Lane rows
~~~~~~~~~

Lane L (0 to 95) of a lane row holds one group in bits ``8L+7:8L``, trit j
in bits ``8L+2j+1:8L+2j`` coded 00 for 0, 01 for +1 and 11 for -1. An
unpacked tile (G above 32) has one lane row per row, with the row's groups in
lanes 0 to G-1. A packed tile (G at most 32) has row 3m+j of the tile in lanes
32j to 32j+G-1 of lane row m. Every other lane is zero.

Tables
~~~~~~

For a group with trits t0 to t3, v = sum of (t_j + 1) * 3^j is 40 for the
zero pattern. For v above 40 the lookup is entry v - 40, and for v below 40
it is minus entry 40 - v. Entry i (1 to 40) is the signed sum over j of
t_j * q_j for the pattern with v = 40 + i, 10 bits. ``prs_tbl_tw_data`` holds
entry i in bits ``10i-1:10i-10``. With ``rep`` set the write also goes to
lanes L+32 and L+64. The builder writes all 96 lanes of every table, with q
forced to zero for elements at or past K.

The builder writes one table per pass (one pass is one tile for one token)
and pulses ``prs_tbl_tdone`` when it is complete. The array pulses
``prs_lut_trel`` when the last lane row of a pass has read its tables. The
builder counts two table banks as credits, starting with both free, spends
one on each pass it starts and gets one back with each release. The table
write carries no bank, because the array takes tables in the order they
complete (see Lookup tables).

Spans
~~~~~

A bundle carries up to three closed spans:

- ``prs_lut_sp_mask[2:0]``, ``prs_lut_sp_value[3*ACC_W-1:0]``,
  ``prs_lut_sp_row[23:0]``, ``prs_lut_sp_token[2:0]``, ``prs_lut_sp_end``.
- Per row and group, unpacked: position j is scale group 3 * slice + j of the
  row. Packed: position j is row 3m+j, scale group 3 * slice.
- Per row and per tensor: a closed row sum, emitted in the last slice of the
  row block, in position 0 unpacked and position j packed.
- ``end`` marks the last bundle of a pass, and a pass that closes no span
  sends one bundle with an empty mask and ``end`` set.
- ``prs_lut_sp_row`` is one 24-bit value, the job row of position 0: 256 * rb
  plus the lane row (unpacked) or three times the lane row (packed). In a
  packed tile position j holds row + j, and in an unpacked tile every position
  belongs to that row.

The array holds ``PRS_DQ_CREDITS`` credits and spends one on each bundle it
emits, so a lane row enters the array only when its bundle has room.

Correction (build R)
~~~~~~~~~~~~~~~~~~~~

The correction unit computes, for every lane row of every pass, the offset
and residual terms of the spans the lane row carries, and the array adds
them to the lane thirds before the accumulate stage. Build D has no
correction unit, and its array adds nothing.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Payload
   * - ``prs_tbl_qs_*``
     - tbl to cor
     - ``valid`` (pulse, always accepted), ``chunk[3:0]``, ``data[255:0]``,
       ``last``
   * - ``prs_cor_cv_*``
     - cor to lut
     - ``valid``, ``ready``, ``data[3*ACC_W-1:0]``, one entry per lane row
       per (tile, token)

Slice values. For each tile and token the table builder sends the q values
it reads, as 32-byte chunks (chunk c holds the values of elements
k0 + 32c to k0 + 32c + 31, zero at or past K). The chunks of one (tile,
token) may come in any order and more than once, and ``last`` marks the last
chunk of that (tile, token). With 24 lanes the four quarter tables together
send every chunk, and ``last`` comes with quarter 3. The correction unit keeps
two such slices. It finishes with a slice before the array releases that
pass's table bank, because the array consumes its entries, so the builder
(held back by the two table banks) never overwrites a slice in use.

Each slice is kept as twelve 256-bit chunks in flops, and a chunk loads whole
on its own gated clock, so the store has no enable muxes. The chunk sums load
the same way. The four value reads of a row share one select of the pass's
buffer, and each read then ANDs the bytes with one-hot lines decoded from its
9-bit index and ORs the results. An index of 384 or more raises no line and
reads zero. With this store ``make synth UNIT=cor BUILD_R=1`` gave the unit
54,418 cells at both widths (``LANES`` 24 and 96), of which ``prs_cor_slice``
took 26,914, measured before ``prs_ram_sp_keep`` and before the offset store
became a ``prs_entry_store``. On the tree with ``prs_ram_sp_keep``,
``make synth UNIT=cor LANES=24 BUILD_R=1`` gave 53,632 cells.

Correction entries. Entry j (bits ``ACC_W*j`` upward) is the correction of
lane third j, a two's complement fixed-point value with 9 fraction bits:

- unpacked, per row and group: o * (sum of q over scale group 3s + j) plus
  the residual terms of the row that fall in that group;
- unpacked, per row and per tensor: the row's residual terms of the slice in
  entry 0, plus o * S in the row block's last slice, other entries zero;
- packed: the same for row 3m + j, entry j, and zero for a third without a
  row.

The array takes one entry with each lane row it reads in a pass (with 24
lanes, only in quarter 3), and a lane row enters only when its entry is
there. The unit handles one row's four residuals per cycle, so a packed
tile runs at a third of a lane row per cycle when RESIDUALS is set. It keeps
offsets and residuals of two tiles, taken from ``prs_dec_of_*`` and
``prs_dec_rs_*`` in tile order, and the token sums S from
``prs_act_tsum``. Entries leave through a 12-entry output queue, and a lane
row is issued only while the queue, counting the lane rows still in the
pipeline, has an entry free for it.

Offsets are stored 32 to a word, even words in one RAM bank and odd words
in the other, so the three offsets of a lane row, which may straddle two
words, are read in one cycle. This two-bank store is ``prs_entry_store``,
the same module that holds the scales of dequantize. Residuals are stored
one decoder beat (seven rows) to a word. A read is skipped when its word is
the one read last, which lets the metadata writes take those cycles. Each
RAM holds its last read word (``prs_ram_sp_keep``), so a skipped read takes
its word from there. A write to that word clears its tag.

In the array a lane row claims an entry of an eight-entry queue as it
enters, and the entry is read into the pipeline four cycles later. The queue
is a ``prs_gated_fifo`` and keeps 35 bits of each third (26 integer and 9
fraction bits), because every entry is inside the 2^25 row bound. At s6 each
third's lookup sum, shifted left by 9, gets its own entry, and the row sum of
an unpacked per-row tile gets the total of the three entries, formed one
stage earlier, so no add follows another in one stage. Parts and row
accumulators are formed in 35 bits and extended to 40 bits at
``prs_lut_sp_value``. The accumulator word of eight 35-bit rows (280 bits)
is padded to 512 bits to fit two 256-bit macros.

Dequantize takes the 40-bit build R spans through the same accumulation
step as build D. The exact product of a span and a BF16 scale has at most 48
significant bits, so it enters the group sum exactly in both builds.

Weight decoder
~~~~~~~~~~~~~~

The decoder takes beats from ``prs_wf_*`` into a two-entry input buffer, so
its ready to the weight fetch comes from registers. The beat at the head of
the buffer is checked whole in the cycle it is first used: the response, the
codes or entries of its part and a stream longer than its layout, ranked as
the interface specification gives them. A beat with an error is reported and
nothing of it leaves the decoder. A clean metadata beat goes whole into the
buffer of its stream, ``prs_dec_sc_*``, or ``prs_dec_of_*`` and
``prs_dec_rs_*`` in build R.

A stream shorter than its layout is short at its first missing beat, which
never reaches the decoder. Its last beat is therefore taken as a clean beat
and ends its tile when it is the tile's last, so that tile reports without
error and its row block can be written. The decoder then takes no further
beat (``short_pend``) and reports code 0x22 at W_ADDR + W_LEN once the tile
of the missing beat is current.

A weight beat is decoded in sub-beats, one per cycle, and stays at the head
of the input buffer until its last sub-beat. The groups of the part enter a
queue of 2 * LANES groups, and the padding groups after the last are never
queued. The lane row is written in sub-rows of LANES lanes, sub-row s in
lanes LANES * s to LANES * s + LANES - 1, so a lane row takes 96 / LANES
cycles. Each sub-row takes the next groups of the queue in lane order and
leaves the lanes outside the tile layout at zero. In a packed tile the lanes
of each lane third read the queue shifted by the empty lanes of the thirds
before it. The lane row is offered once its last sub-row is written.

The first sub-row of the next lane row is written while the lane row is
offered. It goes to the output if the array takes the row in that cycle, and
otherwise into a skid of one sub-row, which moves to the output in the cycle
the array takes the row. The queue, its room test and the sub-row counter
therefore depend on registers only, and ``prs_lut_lr_ready`` drives only the
output registers and the skid's valid bit. Later sub-rows are written
only while no lane row is offered, so with 24 lanes a skid that is full holds
the next sub-row back.

The room test also starts from registers. The number of groups the head
sub-row takes is held in a register and set one cycle ahead from the state
the head moves to: the next sub-row of the same lane row, the first sub-row
of the next lane row, or the first sub-row of the next tile. Each held tile
shape keeps the groups of its first sub-row, computed when the shape is
pushed. While the next head is still to be pushed, the register takes the
value of the decoder's current shape on every cycle, so its select does not
wait for the push. The decoder's ready is then a compare of the sub-beat's
group count with the free groups now and after the head's pop.

.. list-table::
   :header-rows: 1

   * - LANES
     - Sub-beat
     - Groups per sub-beat (two-bit, five-trit, 3-of-4)
     - Queue
     - Metadata buffers
   * - 96
     - 512 bits
     - 64, 80, 96
     - 192 groups
     - two beats
   * - 24
     - 128 bits
     - 16, 20, 24
     - 48 groups
     - one beat

A sub-beat enters the queue when its groups fit after the groups the sub-row
of the same cycle takes. With 96 lanes the decoder therefore takes one beat
per cycle wherever a beat yields at most one lane row. With 24 lanes it
takes one sub-beat per cycle in the same cases, which in 3-of-4 packing
matches the quarter lane row per cycle the array consumes. The two-bit and
five-trit packings fall short of it in the same ratio as at 96 lanes, where a
beat holds 64 or 80 groups. A one-beat metadata buffer takes a beat every
second cycle.

The queue keeps the shape (G, packing, rows) of up to two tiles. A tile's
shape enters with its first weight sub-beat, and the first sub-beat of a
third tile waits while two tiles are in the queue.

The input and metadata buffers are ``prs_gated_fifo`` instances
(``PRELOAD`` = 1), and the skid and the lane-row sub-rows after the first are
``prs_gated_reg`` instances, so every one of them loads through
``prs_clk_gate``. A free buffer
entry or skid loads its input on every cycle, so its enable comes from
registers only. A later sub-row is written only while no lane row is
offered, so its enable does not depend on ``prs_lut_lr_ready``. The first
sub-row keeps an enable mux because it is written in the cycle the array
takes the row.

Scratchpad
~~~~~~~~~~

The activation unit writes a job's quantized tokens into the 64 KiB
scratchpad ring from the job's base (``prs_act_base``, one 16-bit byte
address per job slot). Token t takes the K bytes from base + t * K in element
order, and addresses wrap at 65,536. A job's region is B * K rounded up to
whole 32-byte words, and the next job's base is the end of that region, so
every base is a multiple of 32. ``prs_act_tokens`` counts the complete tokens
of each slot, and the table builder starts a pass of token t only when that
count is above t. When it issues the last scratchpad read of the job's last
tile, the builder frees the job's region, B * K rounded up to whole words,
with one ``prs_tbl_free_*`` pulse, and the activation unit then reuses it.

The rounding is needed because the scratchpad RAM has no byte enables. The
writer's last word of a job holds stale bytes past the job's end, and they
must not land on another job's bytes. Since every region is whole words, the
occupancy is too, and a job fits when its exact B * K fits. A job of
B * K = 65,536 therefore still fits an empty ring. Two jobs whose B * K sum
to at most 65,536 but whose rounded regions do not (200 and 65,336, say)
wait for each other.

Activation unit
~~~~~~~~~~~~~~~

Both passes over a token go through the same intake at one beat per cycle.
It registers the beat with its burst tag, then each value's mask for K and
non-finite flag, then the four largest magnitude keys and the first failing
lane. An error response ranks ahead of the beat's values. A fourth stage
finds the beat's maximum and the token's running maximum. A token's absmax is
stored after its last first-pass beat, one cycle before its first second-pass
beat can reach the quantizer. The intake never stalls, so its stage registers
load on every cycle and are read only under their valid.

A burst tag holds the burst's length, its first beat in the token, the token,
the slot, the pass and the end flags. The address of the burst at the head
and the size of a token's last beat come from copies of the slot's base,
stride and K, loaded when the slot's command is accepted, so the unit reads
no record field after the command. A slot takes a new command only once
every tag of its previous job has left, which ``a_slot_tags_gone`` asserts.
The head address starts at the job's base and follows the issue order, going
back to the token start after a first pass and on by the stride after a
second pass. Beats after an error are dropped unread, so the address check
``a_tag_addr`` is off after a halt and while a flush is requested.

The quantizer takes LANES / 3 values per cycle, a whole beat with 96 lanes
and a quarter of one with 24. The registers of each stage are one
``prs_gated_reg``, which loads only for a valid group, so they need no enable
mux. Sums of four q, then of up to four such sums, then the group's sum and
the running sum form the token sums, which land two cycles after the token's
last group. Each token's sum is a ``prs_gated_reg`` of its own and has no
reset. A sum is written before its token's count rises, which
``a_tsum_before_count`` asserts. The correction unit loads the sums of a
pass when the pass starts (``mult0`` and ``mult1`` in ``prs_cor``), and
``a_tsum_written`` asserts that they were written for the pass's own job by
then.

With 96 lanes, the q values of a beat go into a q buffer of 512 entries in
two single-port banks, and the writer takes one entry per cycle. With 24
lanes, the checked second-pass beats are buffered instead, 256 beats with the
low half in one bank and the high half in the other. A reader walks the beats
in groups of eight values, with the slot, batch and K of each job from its
own job queue, so the banks hold only values. A half read from a bank is
copied into flops on a gated clock in the cycle it arrives, so one read
serves two groups, and the other bank is read while the first is used. A
beat write takes both banks and delays the reads. A group is only sent into
the quantizer when a ten-entry FIFO behind it has room for every group in
flight, so the quantizer never stalls. One register stage ahead of the FIFO
keeps each token's sum ahead of its count.

The read issue sends a second-pass burst only when the buffer, less one
burst, can take every beat already requested, because the read data port
cannot be held. The buffer is 512 q entries with 96 lanes and 256 beats with
24 lanes. A beat leaving the buffer is counted one cycle late. With 96 lanes
the pop follows the scratchpad write grant and so the table builder's read
address, which arrives late in the cycle.

The writer packs the q groups into 32-byte words of the scratchpad ring. A
group is rotated by the write offset modulo its size and repeated across the
word, so a byte merge places it at any offset. Every write covers a whole
word, and the bytes past the last group come from the word being filled, not
from the RAM. A token's last bytes are written at once, so its count rises
only when the token is complete. At the end of a job the write pointer moves
to the next word, after the spill of the last group when there is one.

The scratchpad is eight word-interleaved banks of 256 words. A read at any
byte address takes the addressed word and the one after it, which is in the
next bank. Each byte position picks one of the two words by comparing itself
with the offset, and the merged word is then rotated down by the offset. Reads
win a bank conflict and the writer waits.

The RAM read data is valid only in the cycle after its read, and every
reader in the unit takes it in that cycle:

- the q buffer pushes each read entry into a three-entry prefetch FIFO, and
  a read issues while the FIFO and the read in flight hold at most two
  entries;
- the beat buffer reads each half through ``prs_ram_sp_keep`` and takes the
  second group of a half from the held word on any later cycle;
- the scratchpad aligns the two words it read and registers the result,
  which the table builder takes exactly two cycles after its read.

With 24 lanes, a job's quantize pass takes at least B * K / 8 cycles. In the
unit testbench (``make -C dv/unit/act LANES=24``, ``test_throughput``), two
tokens of 32,768 values take 10,338 cycles from the first to the last read
beat, against 4,096 with 96 lanes. The loss over the eight-value rate comes
from bursts of buffer writes, which hold off the reads of both banks.

Tile buffer
~~~~~~~~~~~

The array keeps two tiles in two halves of a buffer made of two single-port
banks of 256 lane rows, one for even and one for odd lane rows, 48 KiB in all.
The decoder writes a tile into the half that took its tile command, through a
two-entry write queue. The queue head is written when no read uses its bank in
that cycle, because a read always wins. The first pass of a tile reads a lane
row only after it has reached the RAM, and every later pass replays the whole
tile. A lane row may enter the array in the cycle its write lands, since its
read comes a cycle later. The first pass then follows the writer at one lane
row per cycle. Had it waited a further cycle, the read two rows behind the
writer would take the write's bank every third cycle.

These rules were checked with a cycle-by-cycle model of the buffer (tiles of
up to four lane rows, three passes, both halves) and are needed for it to
pass:

- A half is marked filled when its last lane row is taken. The writer takes
  no lane row for a filled half, even while it is still being read, because
  the lane row belongs to the next tile.
- A half is released by the read of its last lane row in its last pass, one
  cycle after that lane row entered, so the next tile cannot be written under
  the read.

The two lane rows of the write queue are held in flops loaded on gated
clocks. With 24 lanes the read output picks the bank and the quarter of the
pass in one select, so only the 192 bits a quarter pass uses leave the
buffer.

Lookup tables
~~~~~~~~~~~~~

Each lane keeps the whole table of its group, entries 1 to 40 as the
builder writes them. The group decode of a lane forms the balanced-ternary
value t0 + 3 * t1 + 9 * t2 + 27 * t3 of its four trits, which is v - 40 in
the terms of Tables. Its magnitude selects one of the 40 entries (0 selects
zero), a negative value negates the entry, and the result is the 10-bit
lookup. The select is one AND-OR over the 40 entries, and the negation
follows it in the same stage. The bound checker of the table load forms
every lane's lookup again from the lane row and the read copy by the rule
under Tables, and checks on every table write that each entry is the sum of
the entries of its two trit pairs.

The table is held in two copies in flops, each a ``prs_gated_reg`` of 400
bits. Table writes go to the spare copy, whatever their bank, and lookups
read only the read copy, so a lane needs no bank mux. A write loads a whole
lane, and a load moves every lane at once, so neither copy has an enable
mux. The spare copy takes the next table while the read copy serves the
current pass, and with batch above 1 the builder writes the table of each
token in turn.

A complete table is loaded into the read copy at the end of the cycle in
which the pass before makes its last lookup, but no earlier than the cycle
after its ``prs_tbl_tdone``. Releases are raised as before, so the builder
still works with two banks. It can write a new table only after a release,
and its first write then lands no earlier than the load, which takes the
spare copy from before that edge. Tables are read in the order they
complete, so a table write carries no bank.

Row accumulators
~~~~~~~~~~~~~~~~

The row accumulators are words of eight rows in one single-port RAM. A lane
row that adds to a stored word reads it at s5, and the word is taken into a
register at s6, the only cycle in which the macro's read port is defined. A
lane row never uses a word read for an earlier one. Entry reserves the port
for the read and for the write-backs at s9 and s10, so a read never meets a
write. The bound checker of the accumulate stage asserts both rules.

At s7 the lane row's window is its first word and the next one, 16 rows. A
lane row adds to rows ``lane0`` to ``lane0`` + 2 of the window only, so each
of the three positions picks its row, adds its part in one adder and puts
the sum back. The sums are registered for the span values at s8, and a
direct group span (96 lanes) adds its parts to zero. The window's first word
is registered for the write-back at s9. A straddling lane row's second word
is in the current-word register at s8, and its write-back at s10 is loaded
from there.

Reorder buffer
~~~~~~~~~~~~~~

Burst k, counted from reset or the last flush across jobs, takes ID k mod 4
and reorder slot k mod 32. It is issued only when that slot has drained and
fewer than 16 bursts are still waiting for their last beat, so each ID's queue
reduces to a lap count. R beats are written at (slot, beat) through two
beat-parity banks with a two-entry skid each, and the drain reads the head
slot in issue order. The weight fetch counts the beats of each burst itself.
RLAST is only checked by an assertion. A beat can be drained once it has
passed the R register and is neither in the write stage nor in its bank's
skid. The drain slot is the oldest busy one, so while its burst is still
arriving, its ID's beat count says which of its beats have passed. Each beat
keeps only bit 1 of its RRESP, because the decoder reads no other, so an error
beat reaches the decoder as SLVERR. ``prs_wf_idle`` means that no burst is
outstanding on the port. It is registered, so it follows the last beat by one
cycle. A flush does not wait for the drain, and beats not yet drained are
discarded.

A bank has one port, so a beat in the write stage and a drain read of the
same bank conflict. The drain wins, and the beat waits in its bank's skid.
A skid writes its oldest beat to the bank on every cycle in which the drain
does not read that bank, so a beat passes through the skid in one cycle
when the bank is free. When the skid holds two beats and a third arrives,
the skid writes its oldest beat even if the drain wants the bank, and the
new beat takes the freed entry. The drain then waits one cycle. A skid
therefore never holds more than two beats and ``RREADY`` never falls. The
skid control clears the popped entry before it sets the pushed one, because
a full skid pops and pushes the same entry in a cycle with a press.

Drained beats wait in a three-entry output queue whose head entry drives the
beat stream. The drain reads a bank only while the queue and the read in
flight hold fewer than three beats between them. This counts registered state
only, so the decoder's ready does not reach the bank RAMs in the same cycle.
The bank read data is valid only in the cycle after the read, and every beat
read is pushed into the queue in that cycle. The queue is a ``prs_gated_fifo``
and each skid entry a ``prs_gated_reg``, so every entry loads on its own gated
clock and needs no enable mux, and the entries are read through one-hot
pointers as one AND-OR per bit.

There are twice as many slots as bursts in flight because a burst keeps its
slot after its last beat until every older burst has drained. When IDs
return out of order, beats of younger bursts wait behind an older one that is
still arriving, and the drain, at one beat per cycle against about 0.9 beats
arriving, works such a backlog off slowly. With one slot per burst in flight
those beats held up to five of the 16 slots, and the 11 or 12 bursts left on
the port did not cover the 180 to 204 cycles of read latency. The extra slots
take the upper half of the bank macros, which was unused before, so each bank
is 256 words deep on the same macros.

A Murphi model of this protocol (2 IDs, 4 slots, at most 2 bursts in flight,
bursts of 1 or 2 beats, responses of different IDs interleaved beat by beat,
an error response, a flush and a reset that also resets the memory side)
explores 261,120 states without error or deadlock under ``make model``. It
leaves out the bank skid timing, which the cycle model of the tile buffer
covers for the same bank structure, and the data values, which it tracks as
beat identities.

The RTL in the same configuration is proved under ``make formal`` to lose,
duplicate and reorder no beat, with slot reuse inside the proof (the
verification note, "Weight fetch proof").

The tile buffer model explores 16,033 states under ``make model``. It leaves
out flush and reset.

Quarter passes (LANES = 24)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With 24 lanes the stream, the lane rows, the tile commands and the tile buffer
are as above. The array makes four passes over each tile for each token, one
per quarter q (0 to 3), in the order tile, token, quarter. Quarter q looks up
lanes 24q to 24q+23 of every lane row, and each quarter pass has its own table
of 24 groups. The design is the same RTL with ``LANES`` as a parameter.

Tables:

- Lane g of the table of quarter q holds group 24q + g of the slice, built
  from elements k0 + 4 * (24q + g) upward. The builder writes lanes 0 to 23 and
  never sets ``rep``.
- In a packed tile lane L of the lane row carries group L mod 32 of its row,
  so lane g of quarter q holds group (24q + g) mod 32. A quarter therefore
  means the same 24 lane positions in both kinds of tile, and the packed table
  is the 32-group table rotated by 24q mod 32. The builder reads it as the slice's
  32-byte chunks (3q + c) mod 4 for c = 0 to 2.
- Every quarter pass is a pass of the bank protocol. The builder pulses
  ``prs_tbl_tdone`` once per quarter table and the array pulses
  ``prs_lut_trel`` once per quarter pass, so a tile takes 4 * B tables.

Spans:

- Quarter q uses three segments of eight lanes, and segment s belongs to lane
  third (3q + s) / 4. Lane third 0 is therefore quarter 0 and the first
  segment of quarter 1, and every third spans one and a third quarters.

  .. list-table::
     :header-rows: 1

     * - Quarter
       - Thirds of segments 0, 1, 2
     * - 0
       - 0, 0, 0
     * - 1
       - 0, 1, 1
     * - 2
       - 1, 1, 2
     * - 3
       - 2, 2, 2

- Per row and per tensor, each quarter adds its part to the row accumulator in
  the same way a slice does. A row span starts in quarter 0 of the row block's
  first slice and closes in quarter 3 of its last slice.
- Per row and group, the three thirds of lane row m are carried in
  accumulator rows 3m to 3m+2 (words 0 to 95 of the accumulator RAM, addressed
  without the token, because one token is in flight at a time). They start in
  quarter 0 and are read out in quarter 3.
- Bundles are sent only in quarter 3, so dequantize sees the same bundles in
  the same order as with 96 lanes. Credits are spent only in quarter 3, and
  ``end`` is set on the last lane row of quarter 3.

Tile buffer: a tile is read 4 * B times. The first quarter pass of token 0
follows the writer as before, and the half is released by the last lane row of
quarter 3 of the last token.

Dequantize and write-back
~~~~~~~~~~~~~~~~~~~~~~~~~

The unit queues the span bundles and turns them into
operations for a floating-point datapath. The datapath has a lane for each
span it takes in a cycle, three with 96 lanes and one with 24 lanes, where the
array sends a quarter of the bundles. Weight scales come from a store of four
tiles, one for each entry of the tile command ring. Per row and per tensor
the product of a span and its scale is rounded to 24 bits, and per row and
group the exact product is added to the row's group sum. The results are
gathered into 16-row words of an output buffer of two row blocks, from which
a committed row block is written.

The word being gathered is not cleared when a pass starts, and a result whose
lanes cross into the next word is written whole only while a word is being
gathered. Both are safe because every pass puts out its rows in order from
row 0 without a gap, up to the row count of its block, so stale rows of the
gathered word lie past the row count, where the write strobes exclude them.
The checker asserts these conditions (``a_obuf_first_row``,
``a_obuf_lanes_low``, ``a_obuf_rows_in_order``, ``a_obuf_rows_whole``).

.. list-table::
   :header-rows: 1

   * - Tile
     - Operation with 96 lanes
     - Operation with 24 lanes
   * - Per row or per tensor
     - a bundle
     - a span
   * - Per row and group, unpacked
     - a bundle (one row, three groups)
     - a bundle, one span at a time
   * - Per row and group, packed
     - a bundle (three rows, one group each)
     - a span

Per row and group, the groups of a row are summed in ascending K. With 96
lanes the three spans of a bundle pass three accumulation steps in a chain.
With 24 lanes there is one step. The first span of a row is loaded from the
issue register, and each later span returns to the load exactly one step
latency later (8 cycles in both builds), in the cycle the step puts out the
sum that it adds to. A returning span takes the load slot ahead of a new
operation. All rows of a pass carry the same spans, so they finish in the
order they started, and every word of the pair store is still written whole.

The step is a loop only across the spans of one row, and those rows are
independent, so the rows of a pass fill the slots between a row's returning
spans. The single step then takes one span in every cycle.

The step latency is set once, from the adder latency in ``prs_dq_defs.vh``,
and ``prs_dq_fp`` passes it to the issue stage and to the chain. The checker
asserts that step 0 puts out a product added to +0 exactly one step
latency later (``a_step_latency``), and with one span per cycle that a
returning span finds the previous span of its row at the chain output
(``a_return_meets_step``).

A packed per-group tile is always the last slice of its row block, and each
of its rows has one group in it. With 96 lanes its bundle is one operation
whose three rows go through the chain side by side. Step j adds span j to the
sum of row r + j, which is read from the pair store with the rest of the
operation and delayed to meet the step, and the step's result is delayed to
the end of the chain. The three lanes then round their results as row results
are rounded, so the operation leaves in one cycle like a chained one. The
rows of a bundle can reach into the next pair word. Such an operation reads
the upper word as it issues and takes its lower rows from the word the pair
store holds. The array sends a packed pass from row 0 in steps of three, so
the operation before a straddling one lies in the same lower word and has
either read it or found it held. A packed tile writes no sums, and the
hazard check held that earlier operation until every older write to the word
was done, so the word is still held when the straddling operation issues.
The checker asserts this (``a_straddle_held``).

- The end operation of a pass waits until no span is out. A returning span
  therefore takes the fields it shares with its pass from the issue register,
  which holds an operation of the same pass.
- The unit moves on to the next tile when the end operation enters the issue
  register, which is before the last spans of the pass have read their
  scales. The scale writer therefore keeps off that tile's slot of the store
  while spans are out.
- An empty position of a bundle adds +0, which leaves the sum unchanged
  because the sum is never -0.

Per-row and per-tensor results take a short path (product, activation scale,
BF16), and group results a long one (steps, RNE_24 of the sum, activation
scale, BF16). A row operation waits until the last group operation loaded is
far enough ahead that its result leaves first, so results come out in load
order and never two in a cycle. This wait only occurs where a job of another scale mode follows.
The wait also keeps the two paths from meeting in the lanes, which round the
scaled value to BF16 in one unit for both. Lane 0 makes the activation scale
from absmax for every lane.

Scale beats are held in a FIFO of two beats, so the unit takes one in every
cycle. A full per-group tile carries 24 scale beats in the weight stream,
against 256 weight beats in three-of-four packing.

The 24-lane array sends the bundles of a pass in its last quarter, one per
cycle, and a per-group bundle carries three spans, against one span per cycle
in the datapath. Over the whole pass the datapath has a cycle for every span
(three quarters of the pass's cycles), but in the last quarter it falls behind
by up to two thirds of the pass's bundles, 171 for 256 rows. The bundle queue
therefore holds 256 bundles, and the unit returns a bundle's credit as soon as
the queue has room for it beside every bundle the array can still send, that
is the array's 16 credits less those it is owed. A credit kept back is returned
when a bundle leaves the queue, one credit per cycle. While the datapath
keeps up, each credit returns in the cycle after its bundle arrives.

The bundle queue is held in two single-port RAM macros of 128 words, even
entries in one and odd entries in the other, between a stage of two bundles
and a head FIFO of three bundles, from which operations are taken. A bundle
that arrives while nothing older is queued goes straight into the head FIFO,
so a unit that keeps up with the array never uses the RAM. Otherwise the
bundle waits in the stage and is written from there, so the RAM ports depend
on flops alone. A read is issued while the head FIFO and the read in flight
hold fewer than three bundles between them, and its data is taken into the
head FIFO in the next cycle, before a later access can change the read port.

When a write and a read fall in the same macro, the read goes first unless the
stage is full. After such a clash the write and the read of each cycle go to
different macros for as long as both go on, so a backlog drains at one bundle
per cycle even while the array sends one per cycle.

The write-back reads the two 256-bit words of a beat from the output buffer.
The low word is loaded into a register in the cycle after its read. The high
word drives the W channel from the output buffer's held read word
(``prs_ram_sp_keep``), which no read replaces while the beat waits for ready
(``a_high_word_kept``). The next beat's first read goes out in the cycle the
held beat is taken, so a beat leaves at most every other cycle. Write
responses return in burst order, and the address of a failing burst is found
by a second walk over the row block's bursts.

The pair store and the scale store skip a read when the word they need is the
one read last (a tag hit). The scale store is a ``prs_entry_store`` with 16
scales to a word, and its banks hold their last read word
(``prs_ram_sp_keep``). The pair store keeps the word it read in a
``prs_gated_reg`` of its own, loaded in the cycle after the read, because a
straddling operation needs that word and the next read's data in the same
cycle.

The issue register, the pair word being gathered, the output word being
gathered, the write-back's low word, the pair store's held word, the held
read words of the RAM wrappers, the tile command ring and the scale beats load on gated clocks instead
of through enable muxes. A free ring entry and a free scale beat entry load on
every cycle in which they are ready, so these gates are enabled from flops
alone and not from the sender's valid. Every one of them is a
``prs_gated_reg``, so the proofs see an enable.

Group sums
^^^^^^^^^^

A group sum is a float with the sign and the 12-bit two's complement exponent
of the internal float and a 61-bit significand that keeps its leading one, 74
bits in all. Its value is the significand times 2^(exponent - 60), and zero
is an all-zero word. The pair store holds eight of them in each word (592 of
the macro's 768 bits), and ``prs_dq_imul`` puts out the product both rounded
to 24 bits and exact, with a significand of 40 bits in build D and 48 in
build R, at the same latency. Within the interface ranges a nonzero group sum
is at least 2^-142 and below 2^162, far inside the exponent range.

The step is ``prs_dq_wadd``, which adds an exact product to a group sum and
rounds to 61 bits, nearest even. The smaller operand is aligned into a
window of the 61 bits and three more (guard, round and a sticky bit that
collects everything shifted past it), and the sum is formed in 65 bits. When
the exponents differ by two or more, a subtraction loses at most one leading
place, so the round bit stays above the sticky bit. Otherwise no bit is
shifted out and the sum is exact before the final rounding.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - both exponent differences, significand compare in two halves
   * - 2
     - larger operand first, shift distance (64 and more taken as 64)
   * - 3
     - alignment shift and sticky bit, complement for a subtraction
   * - 4
     - low 33 bits of the sum
   * - 5
     - high 32 bits with the registered carry
   * - 6
     - leading zero count
   * - 7
     - normalize shift and exponent
   * - 8
     - rounding increment and carry into the exponent

The 65-bit add is split after bit 32 with its carry registered between
stages 4 and 5. A zero result is +0 unless both operands were -0, and the sum
starts at +0, so it is never -0. The final RNE_24 of a group sum takes one
cycle in ``prs_dq_narrow``.

The step's checker (``prs_dq_wadd_chk``) asserts that the larger operand
never borrows (``a_no_borrow``), that the normalized sum has its leading one
(``a_norm_lead``), that every result keeps its leading one or is a zero with
a zero exponent (``a_sum_lead``) and that a zero result is -0 only when both
operands were (``a_sum_zero_sign``). The step has no valid, so each is judged
only when the operands it came from were in this form.

Accumulator bounds
------------------

No sum in the datapath can overflow within the limits of the interface
specification: K at most 32,768, \|q\| at most 127 (the quantizer never makes
-128), trits in {-1, 0, +1}, offsets from -2 to +127/64, and up to four
residuals of magnitude at most 448 per row and slice. A row of 32,768
elements spans at most 86 slices. We write S for the largest token sum,
32,768 * 127 = 4,161,536, and R for the largest residual sum of one row and
slice, 4 * 448 * 127 = 227,584.

The table gives each quantity with its signal, its width in bits (two's
complement unless marked unsigned), the worst-case magnitude and its
derivation. Build R values carry 9 fraction bits (6 for the offset product)
and are given in units of one. The margin is the largest magnitude the signal
can hold divided by the worst case.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Signal
     - Bits
     - Worst case
     - Derivation
     - Margin
   * - Activation in the table builder
     - ``prs_tbl_chunk_s4``, per byte
     - 8
     - 127
     - quantizer clamp
     - -128 unused
   * - Pair sum
     - ``prs_tbl_pair_s5``
     - 10
     - 254
     - 2 * 127
     - 2.01
   * - Table entry
     - ``prs_tbl_tw_data``
     - 10
     - 508
     - 4 * 127
     - 1.006
   * - Entry index
     - ``prs_lut_index_s3``
     - 6, unsigned
     - 40
     - 1 + 3 + 9 + 27
     - 1.57
   * - Lookup
     - ``prs_lut_lookup_s4``
     - 10
     - 508
     - one table entry
     - 1.006
   * - Lane third, 96 lanes (carry-save pair and sum)
     - ``prs_lut_sum_s5`` + ``prs_lut_carry_s5``, ``prs_lut_third_s6``
     - 15
     - 16,256
     - 32 * 508
     - 1.008
   * - Lane third, 24 lanes
     - as above
     - 15
     - 4,064
     - 8 * 508
     - 4.03
   * - Row part of a lane row, build D
     - ``part_s7`` of ``prs_lut_acc``
     - 17
     - 48,768 (12,192 at 24 lanes)
     - 96 * 508
     - 1.34
   * - Third part of a lane row, build D
     - ``part_s7``
     - 17
     - 16,256 (12,192 at 24 lanes)
     - 32 * 508
     - 4.03
   * - Row accumulator and row span, build D
     - accumulator words, ``prs_lut_sp_value``
     - 32
     - 4,161,536
     - S
     - 516
   * - Scale-group span, build D
     - ``prs_lut_sp_value``
     - 32
     - 16,256
     - 128 * 127
     - 132,104
   * - Slice values in the correction unit
     - ``prs_tbl_qs_data``, per byte
     - 8
     - 127
     - quantizer clamp
     - -128 unused
   * - Sum of eight values
     - ``eights_s1`` of ``prs_cor_slice``
     - 11
     - 1,016
     - 8 * 127
     - 1.007
   * - Chunk sum
     - ``chunk_sum_s2``, ``csum0``, ``csum1``
     - 14
     - 4,064
     - 32 * 127
     - 2.02
   * - Scale-group sum of q
     - ``gsum0``, ``gsum1``
     - 16
     - 16,256
     - 128 * 127
     - 2.02
   * - Offset multiplier
     - ``pass_mult`` of ``prs_cor``
     - 24
     - 4,161,536 (16,256 per group)
     - S
     - 2.02
   * - Signed residual activation
     - ``sq_s2`` of ``prs_cor_math``
     - 9
     - 127
     - quantizer clamp
     - 2.01
   * - Residual significand product
     - ``product`` of ``prs_cor_math``
     - 13
     - 1,905
     - 127 * 15 (significand in eighths)
     - 2.15
   * - Residual term
     - ``term_s3``
     - 27, 9 fraction
     - 56,896
     - 448 * 127
     - 2.30
   * - Residual pair
     - ``pair_s4``
     - 28, 9 fraction
     - 113,792
     - 2 * 448 * 127
     - 2.30
   * - Residual sum of a third
     - ``quad_s5``
     - 29, 9 fraction
     - 227,584
     - R
     - 2.30
   * - Offset term
     - ``ofs_prod_s3``
     - 32, 6 fraction
     - 8,323,072
     - 2 * S
     - 4.03
   * - Correction entry, per row or tensor
     - ``sum_s6`` of ``prs_cor_math``, ``cv_s6`` of ``prs_lut_acc``
     - 40 in ``prs_cor_math``, 35 in the array, 9 fraction
     - 8,550,656
     - 2 * S + R
     - 125.6, 3.92 in the array
   * - Correction entry, per group
     - as above
     - 40 in ``prs_cor_math``, 35 in the array, 9 fraction
     - 260,096
     - 2 * 128 * 127 + R
     - 4,128, 129.0 in the array
   * - Row part of a lane row, build R
     - ``part_s7``
     - 35, 9 fraction, held sign-extended to 40
     - 8,599,424
     - 96 * 508 + 2 * S + R
     - 3.90
   * - Group part and scale-group span, build R
     - ``part_s7``, ``prs_lut_sp_value``
     - 35, 9 fraction (40 at the port)
     - 276,352
     - 3 * 128 * 127 + R
     - 121.4
   * - Row accumulator and row span, build R
     - accumulator words, ``prs_lut_sp_value``
     - 35, 9 fraction (40 at the port)
     - 32,056,832
     - 3 * S + 86 * R
     - 1.047
   * - Quantized activation
     - ``prs_act_q_s10``
     - 8
     - 127
     - quantizer clamp
     - -128 unused
   * - Sum of four activations
     - ``prs_act_four_s11``
     - 10
     - 508
     - 4 * 127
     - 1.006
   * - Sum of sixteen activations
     - ``prs_act_sixteen_s12``
     - 12
     - 2,032
     - 16 * 127
     - 1.007
   * - Beat sum
     - ``beat_sum_s12``
     - 13
     - 4,064
     - 32 * 127
     - 1.008
   * - Token sum
     - ``token_sum``, ``prs_act_tsum``
     - 24
     - 4,161,536
     - S
     - 2.02
   * - Span operand of dequantize
     - ``op_value`` of ``prs_dq``
     - 32 or 40
     - as the spans above
     - one span
     - as the spans
   * - Span magnitude
     - ``mag_s1`` of ``prs_dq_imul``
     - 32 or 40, unsigned
     - as the row spans
     - one span
     - 516 or 33.5
   * - Exact product with the scale significand
     - ``prod_s2`` of ``prs_dq_imul``
     - 40 or 48, unsigned
     - 255 times the row span
     - 8-bit significand
     - 1,036 or 67

The table entries, the lookups and the lane third sums at 96 lanes have
almost no margin. They are exact only because -128 never occurs: a q of
-128 under a trit of -1 gives a term of +128, and four of them overflow a
10-bit entry. The partial sums of the activation unit are as tight, but a
sum of -128 values would still fit them.

The build R row bound is the specification's 2^25 with about 5% to spare. It
counts four residuals of 448 in every slice, including a last slice of only
128 elements.

Every row is asserted in a bound checker (``prs_<unit>_bound_chk``) in
every simulation. A stage with a valid signal is checked whenever it is
valid. The adder trees and the integer stages of ``prs_dq_imul`` have no
valid, so each of their stages is checked whenever its input was in range one
cycle before. The build R slice parts and correction entries, the build R
scale-group spans and the span operands of dequantize are checked by
``prs_top_bound_chk`` only, because the array and dequantize testbenches
drive corrections and spans beyond these bounds to exercise the full widths.
The table entry bound is asserted by the table builder's own checker.
