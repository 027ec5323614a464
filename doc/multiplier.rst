Montgomery multiplier
=====================

The multiplier (``msl_mmul``) computes A·B·R^-1 mod N by word-serial CIOS.
Every beat feeds ``LANES`` word multipliers: half of them form a_i·b_j for
``LANES/2`` consecutive words of B, the other half m_i·n_j for the same words
of N. The carry-save products are added into a window of ``LANES/2 + 2``
accumulator words, and the window moves by ``LANES/2`` words per beat. A
product of s words takes ceil(s / (LANES/2)) beats per iteration and s
iterations. The quotient digit of the next iteration is m = t0·n' + a·c, with
c = b0·n' computed once per product, so it needs only the low word t0 of the
updated window. The last iteration's windows go through the resolve pipe,
which propagates carries, takes the radix-4 guard step and assembles rows of
eight words for the operand RAM, the add/subtract unit and dependent
products.

This note describes the rebuilt unit. It keeps the ports and the behaviour
that the sequencer and the P-256 program see: ``msl_unit_if``,
``msl_ram_port_if``, ``msl_fwd_if`` and ``msl_modc_if`` are unchanged, and
so are the rel, wb and forwarding events of each command. Numbers below are
for the DPU build (64-bit words, eight lanes) unless a line says otherwise.

Parameters
----------

The slot counts and the sizes that set the storage depths are parameters of
``msl_mmul``. The engine instantiates the defaults. The formal build at
16-bit words and two lanes sets them smaller.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Parameter
     - Default
     - Meaning
   * - ``SMALL_SLOTS``
     - 12
     - slots for products of up to ``SMALL_WORDS`` words
   * - ``LARGE_SLOTS``
     - 2
     - slots for products of up to ``MAX_WORDS`` words
   * - ``SMALL_WORDS``
     - 16
     - largest small product in words (1,024 bits at 64-bit words)
   * - ``MAX_WORDS``
     - 64
     - largest product in words (4,096 bits at 64-bit words)

Twelve small slots hold ten 576-bit products in flight with two to spare,
and the two large slots hold two products of any size. A small product also
takes a large slot when every small slot is busy.

Storage
-------

Every array above 4,096 bits sits in ``msl_ram_1r1w`` instances. The wrapper
keeps its ports and tiles any depth and width from ``fakeregfile_128x64``
under ``MSL_ASAP7_MACROS`` (columns of 64 bits, banks of 128 rows, the last
column and bank partly used). Without the define it is the project's flop
model with the same read timing: the address is taken at a clock edge and
the data is valid after it. A read of a row written at the same edge returns
the old contents in both.

.. list-table::
   :header-rows: 1
   :widths: 16 26 22 18 18

   * - Array
     - Organization
     - Size (default)
     - Writers
     - Readers
   * - A store
     - one RAM of eight-word rows
     - 54 rows x 512 bits, 8 macros
     - loads, copy
     - quotient path (a_{i+1})
   * - B store
     - one RAM of eight-word rows
     - 54 rows x 512 bits, 8 macros
     - loads, copy
     - issue (four words per beat)
   * - Result store
     - two RAMs by row parity
     - 2 x 34 rows x 512 bits, 16 macros
     - resolve (one row per parity per cycle)
     - drain first, then copy
   * - Accumulator
     - one RAM per window bank, sum and carry side by side
     - 6 banks x 58 rows x 138 bits, 18 macros
     - accumulate
     - accumulate
   * - Modulus cache
     - flops
     - 8 rows x 512 bits (4,096 bits)
     - modulus load
     - issue, ``modc`` port

A slot owns a fixed range of rows in every store: 3 operand rows and 3
accumulator rows for a small slot, 9 and 11 for a large one, and in each
result RAM 2 rows for a small slot and 5 for a large one. The operand rows
hold s + 1 words (the guard word included). The quotient path reads a whole
A row and keeps the word it needs, with the word index registered beside the
read. Word 0 of each slot's A operand, and later word 0 of its result, is
also kept in a register per slot (14 words), because the preparation passes
read it for any slot in the cycle they pick it.

Each store row has a valid bit in flops (54 + 54 + 68 rows, and one bit per
accumulator bank and row, 348). A read of a row whose bit is clear returns
zero at the read data register. The bits of a slot are cleared when the slot
is allocated, and every bit is cleared by abort, ``MUL_CLEAR``, function reset
and reset. This replaces the clear of a slot's accumulator rows at
allocation, which the flop arrays did in one cycle.

Pipeline
--------

Cycles are counted from the lane start L of a beat, the cycle in which its
operands sit in the lane input registers.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Cycle
     - Stage
     - Work
   * - L-4
     - pick
     - One slot is chosen from registered flags (booked, ready, continuing
       iteration) and registered with its beat and iteration numbers
   * - L-3
     - address
     - Row base of the slot plus beat offset for the B store, word address
       of a_{i+1}, cache row, accumulator rows of both window halves. All are
       registered, one copy per lane group and per accumulator bank
   * - L-2
     - read
     - Addresses at the RAM inputs, taken at the end of the cycle
   * - L-1
     - select
     - RAM data, valid masking, words past the value forced to zero, into the
       lane input registers. m comes from the quotient path's last stage or
       from the slot's register
   * - L to L+2
     - lanes
     - Digit products, first reduction, carry-save pair (unchanged)
   * - L+1 to L+3
     - A read
     - Row address of a_{i+1} registered at L+1 and taken by the A RAM at
       the end of L+2. The row is at the RAM output in L+3, where the
       registered word index picks a_{i+1}
   * - L+3 to L+5
     - a·c
     - a_{i+1}·c mod 2^64 on its own low multiplier: operands at L+3, digit
       products at L+4, reduction and prefix add at L+5
   * - L+2
     - accumulator read
     - Bank addresses at the accumulator RAM inputs (formed at L+1)
   * - L+3
     - accumulate
     - Read-after-write bypass, 15-term carry-save update per window word,
       write of the six banks, window registers
   * - L+4
     - quotient 1
     - t0 from the window (five terms to two) and a prefix add into one word
   * - L+5
     - quotient 2
     - The ten digit products of t0·n' below the word, and a·c registered
   * - L+6
     - quotient 3
     - The products packed into seven words (products two digits apart do
       not overlap), a·c as the eighth, four full-adder levels and a prefix
       add, into the lane input registers of the next iteration and the
       slot's m register
   * - L+4 to L+7
     - resolve
     - Last iteration only: terms, word sums, carry-select, ripple and rows
   * - L+8
     - write
     - Result row into its result RAM. A copy or the drain that reads the row
       in this cycle takes it from the pipe instead

The quotient loop stays at seven cycles (L to L+7). The third stage used to
reduce 30 terms (ten digit products of each t0 word and of a·c) and add the
pair in one cycle, 1,375 ps over 2.5 ns. Three changes move that work out of
it: t0 is added into one word in stage 1, which had room for it, so t0·n'
needs ten digit products rather than twenty. a·c is formed ahead on its own
low multiplier from the A read, so it enters stage 3 as one word. Products
two digits apart do not overlap and share a word, so the tree takes eight
terms. The adds of the quotient path and of the low multipliers are a
Kogge-Stone prefix adder (``msl_mmul_add``), because the mapper made a ripple
carry of a plain 64-bit add.

``make synth-mmul`` times the quotient path in a shell
(``msl_mmul_quot_syn``) that registers what the multiplier registers around
it: the window words and their select, n', a_{i+1} and c, and the issue
select into a lane input register. The module alone (``msl_mmul_quot``) has
its last stage ending at an output port with an assumed 500 ps beyond it,
and the mapper, which knows only the 2.5 ns target, does not speed that path
up, so the shell is the figure to use. In the shell (unbuffered netlist, slow
corner) stage 1 has +85 ps, stage 3 +311 ps including the select, and the
16 by 16 digit products of stage 2 -6 ps and of the a·c multiplier -51 ps.
The digit product is the limit of this netlist, as it was before
(-65 ps), and it is not part of the third stage.

The accumulator read for beat k + 1 is taken at the same edge as the write
of beat k. Consecutive beats of one iteration overlap in two window words
(one at two lanes), so the read would see the old row. The addresses are
compared at L+2 and a bank that matches takes the registered write data at
L+3 instead of the RAM data. Beats two apart overlap only at two lanes (one
word), and that row has been written an edge earlier, so one bypass register
per bank is enough. A cover point counts the bypass.

Slot schedule
-------------

A slot goes FREE, LOAD, RUN, FINISH, DONE and back to FREE, with HOLD while
another slot still copies its result. The pick takes, in order:

- the next beat of the iteration under way, so that an iteration's beats
  stay consecutive (the resolve pipe keeps carries between them);
- a candidate slot, the one furthest in its iterations first, ties round
  robin.

A slot becomes a candidate (its pending bit is set) in the cycle its quotient
digit starts in the quotient path or its m0 pass starts, and stays one until
its beat 0 is picked. There is no table of booked cycles, so two products due
in one cycle simply compete and the loser is picked later. A beat picked in
the first cycle meets the digit at the select stage as it leaves the quotient
path (or the preparation), and a later one takes it from the slot's m
register. A slot in LOAD is a candidate only once its last operand row is in
the store, or is written at the pick edge.

Preparation of a product (c = b0·n', then m0 = a0·c) runs on its own low
multiplier of four stages as soon as b0 and a0 are in, from the load data or
from a streamed producer.

Dependent products
------------------

At accept, a source that is the destination of a ``MUL_AB`` still in a slot
is matched, as before. A consumer copies the producer's result rows into its
own A or B rows, one row per cycle, and the write of each row is counted like
a loaded row. The copy starts in the cycle the producer's first row leaves
the resolve pipe and follows the pipe row by row. It reads a row from the
result store a cycle before it writes it, row 0 in the cycle the copy is
picked. A row that leaves the resolve pipe in the cycle the copy wants it is
taken from the pipe into a register instead. A copy therefore writes its rows
in the same cycles as from the old flop rows, except where it waits as
described below. Word 0 of the result goes to the consumer's preparation from the
per-slot register. The producer keeps its slot in HOLD until every copy is
done.

Every store has one writer per cycle, and every result RAM one reader. A copy
waits when a load will write the same store in the cycle of its write, which
the loader's read pipe shows a cycle ahead, because a load cannot wait. The
drain reads the result RAMs first, and a copy of a row of the same parity
waits for it. The checker asserts both rules (``copy_misses_loads``,
``copy_misses_drain``) and covers the row taken from the pipe
(``copy_streams_row``).

The drain reads a row a cycle before it needs it, into its output register or
one spare register, so it still gives one row per cycle. It takes a product
in the cycle the product's last row is resolved when no finished product
waits, and the next product in the cycle the last row of the one before
leaves. Its first row is read in that cycle, from the resolve pipe if the row
is written in the same cycle, so the rows leave in the same cycles as from
the old flop rows.

A consumer accepted in the cycle its producer's drain ends is counted at the
same edge, so the producer goes to HOLD rather than FREE and its rows stay
valid for the copy.

Abort and the clear of secrets
------------------------------

Abort, ``MUL_CLEAR``, function reset and reset clear in one cycle every flop
that can hold a job's value or control: slot states and pending bits, the
pick, address and select registers, the modulus cache and both n' words, the
per-slot c, m, a, a_0 and b0 words, the preparation, a·c and quotient
multipliers, the lane pipelines, the accumulator window and bypass registers,
the resolve pipe, the copy's row register, the drain's output and spare
registers, and every valid bit. The clear wins over
a write or a valid bit set at the same edge. A RAM read in flight returns
data into a select register that is already cleared and does not load it.
Port writes, wb, rel and forwarding valid are gated with abort in the abort
cycle itself. The unit is idle again in the cycle after the clear, as now,
so the engine's done comes at the same cycle count.

A job's done needs no separate clear, because every program ends with the
sequencer's ``MUL_CLEAR`` in its scrub step, whose cost is already part of
the fixed cycle count. Within a job, a slot's rows are invalidated when it is
allocated again.

The valid bits make the old rows unreadable at once. A background pass then
writes zeros into every row whose bit is clear, one row per RAM per cycle,
and reads one row back so that the macro's output register holds zeros as
well. It writes only in cycles without a functional write and reads only in
cycles without a functional read, so it never delays a job and a job's
timing cannot depend on the one before. It never holds idle low and
finishes within 64 cycles of an idle unit (116 at 16-bit words and two
lanes).

At the accumulator, the bypass register wins over the valid mask: the first
beat that writes a row and the next beat that reads it meet at one edge
while the row's bit is still clear.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 26

   * - Figure
     - Target
     - Plan
     - Limit of the plan
   * - 256-bit products, issue interval
     - 4
     - 4
     - one beat per cycle
   * - 1,024-bit products, issue interval
     - 64
     - 64
     - one beat per cycle
   * - Idle lane cycles between 1,024-bit products
     - at most 1
     - 0
     - independent products, two or more in flight. Two interleaved
       dependent chains (RSA CRT) idle about 4 per product
   * - Quotient loop
     - at most 7
     - 7
     - lanes 3, accumulate 1, quotient 3
   * - 256-bit chain, issue to dependent issue
     - at most 36
     - 37
     - three loops 21, word 0 resolved 8, preparation 8 (36 with the fused
       preparation, no margin)
   * - Lone 256-bit product, accept to write-back
     - at most 36
     - 41
     - loads 3, preparation 8, three loops 21, lanes and accumulate 4,
       resolve 4, write 1 (about 38 at best with the preparation fused and
       overlapped with the loads)
   * - Dependent 1,024-bit start after the producer's last beat
     - at most 6
     - 13
     - word 0 resolved 8 cycles after the producer's last-iteration beat 0,
       then preparation 8. The consumer's beat 3 cannot read b12..b15 before
       they are written, so 8 is a floor even with no preparation
   * - P-384 and P-521 products, lane beats
     - 2s²/8
     - 12 and 27
     - ceil(s/4) beats per iteration, against 9 and 20.25

Three figures miss by plan, and they are listed as known misses before any
RTL attempt. The lone product pays for two dependent word products before its
first beat and for three quotient loops, so 36 would need a loop of five
cycles, which the stage table does not allow. The 256-bit chain needs the
fused preparation (a0·b0·n' as one reduction from carry-save a0·b0) to reach
36. The dependent 1,024-bit start waits for word 0 of the result and then for
c and m0. A short path for word 0 (the low 66 bits and the guard step only),
a bypass of streamed half rows into the select stage and the fused
preparation bring it to about 9, still above 6. At 13, two interleaved
RSA-2048 CRT chains take about 198,100 cycles against 200,000.

Modules
-------

``msl_mmul`` keeps the command accept, the loads, the quotient path glue, the
lanes, the accumulator, the resolve pipe, the drain and the modulus cache. The
rest sits in modules of its own, connected by flat ports.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``msl_mmul_pkg``
     - slot and preparation states, target codes, row placement of a slot,
       and the beat record (type ``beat_t`` of the class ``msl_mmul_beat``,
       used by ``msl_mmul`` and ``msl_mmul_issue``)
   * - ``msl_mmul_slots``
     - slot allocation and source match, every per-slot register
   * - ``msl_mmul_store``
     - A, B and result RAMs (``msl_mmul_rows``, each with its valid bits and
       scrub), the read port shared by drain and copy, word 0 of each slot
   * - ``msl_mmul_quot``
     - quotient path from t0 in carry-save to m, with a·c as an input
   * - ``msl_mmul_add``
     - parallel-prefix adder used by the quotient path and the low
       multipliers
   * - ``msl_mmul_issue``
     - pick, address and select stages, lane operands of a beat
   * - ``msl_mmul_copy``
     - copies of a producer's result rows into a consumer's operand rows
   * - ``msl_mmul_prep``
     - preparation passes (c and m0) on their own low multiplier

Status of the RTL
-----------------

The RTL follows this note except where the list below says otherwise. Built
and tested (``test-mmul``, ``test-mmul-w16``):

- the wrapper tiling and its flop model;
- the accumulator in RAM banks with valid bits, the same-edge bypass and its
  cover point, and the scrub, with the rotation selects and write rows taken
  from registers of the read stage, one copy per bank;
- the A, B and result stores in RAM with valid bits and the scrub. The B
  store is read through the pick, address and select stages, with pending
  bits in place of bookings, and the A store from an address registered at
  L+1 for the a·c multiplier;
- the one-cycle clear of every flop listed above;
- the parameters ``SMALL_SLOTS``, ``LARGE_SLOTS``, ``SMALL_WORDS`` and
  ``MAX_WORDS``;
- the split into the modules above, with the beat record declared once;
- copies that follow the resolve pipe, read a cycle ahead or taken from the
  pipe, and a drain that reads a cycle ahead;
- the quotient path with t0 resolved in stage 1, a·c formed ahead and eight
  terms in stage 3.

Every array above 4,096 bits in the multiplier is now in ``msl_ram_1r1w``
instances. The largest flop arrays left are the modulus cache (8 rows of 512
bits, 4,096 bits), the beat records of the lane pipeline (four of about 630
bits at 64-bit words) and the per-slot words (c, m, a, a_0 and b0, 14 words of 64
bits each).

Measured by ``test-mmul``: issue intervals 4.00 (256 bits) and 64.00
(1,024 bits), idle lane cycles 0, quotient loop 7, 256-bit chain 36 cycles
per dependent product. Two figures miss: a dependent 1,024-bit product starts
14 cycles after its producer's last beat (target 6), and a lone 256-bit
product takes 41 cycles from accept to write-back (target 36).

``make synth-mmul`` (unbuffered netlist, slow corner, worst slack at 2.5 ns)
on this tree: quotient path shell -51 ps (stages above), low multiplier
+5 ps, copy -396 ps from its inputs (+622 ps from register to register),
drain -8,246 ps and store -14,529 ps from its inputs (-208 ps from register
to register). The drain and the store fail on unbuffered nets that select or
load a whole row, with a few cells of logic on each path: the load enable of
the drain's output and spare registers (about 1,000 flops, 8.1 ns of the
path), and in the store the load enable of the register that holds a row
taken from the resolve pipe for the drain (512 flops, 12.4 ns). The issue
stage is -6,009 ps from register to register with 15,881 cells, against
-3,785 ps and 5,997 cells before: its output is now the beat record's own
type, where a width parameter used to default to one bit in the run alone
and the rest of the record was dropped. One unbuffered net takes 5.5 ns of
its path. The figures of the other modules are those of the README, from the
tree before this one.

Not built yet: the stream-in write of resolved rows into a subscribed
consumer ahead of its copy, a pick ahead of the consumer's last rows, and the
fused preparation.
