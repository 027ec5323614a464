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
operands sit in the lane input registers. Every beat, a streamed one
included, is picked at L-3 and reaches the lanes three cycles later, and
``msl_mmul_chk`` asserts this (``pick_reaches_lanes``, ``lanes_follow_pick``).
Since all beats take the one path, two beats never meet in a lane cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Cycle
     - Stage
     - Work
   * - L-3
     - pick
     - One slot is chosen from registered flags (pending, rows in,
       continuing iteration) and registered with its beat and iteration
       numbers
   * - L-2
     - address
     - Row base of the slot plus beat offset at the B RAM inputs, taken at
       the end of the cycle. The cache row is read into a register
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

Every 16 by 16 digit product (``msl_mmul_digit``) is formed as sixteen rows
of partial products, a carry-save tree (``msl_mmul_csa``) and a prefix add.
This holds for the lanes, stage 2 of the quotient path and both low
multipliers. The mapper's own product of a plain multiply missed 2.5 ns by up
to 51 ps in the quotient path, and Yosys' Booth mapping by 654 ps.

``make synth-mmul`` times the quotient path in a shell
(``msl_mmul_quot_syn``) that registers what the multiplier registers around
it: the window words and their select, n', a_{i+1} and c, and the issue
select into a lane input register. The shell forms t0 with the
multiplier's own ``msl_mmul_t0``, so the timed terms and tree are those that
ship. The lanes are timed the same way behind their input registers
(``msl_mmul_lane_syn``). Module ports get the budgets of the engine units,
half a period on each side, so a module whose first stage starts at a port
(``msl_mmul_lane``) or whose last stage ends at one (``msl_mmul_quot``,
``msl_mmul_low``) misses alone, and the shells are the figures to use. In
the quotient shell (unbuffered netlist, slow corner) stage 1 has
+312 ps, the digit products of stage 2 +264 ps, those of the a·c multiplier
+237 ps, and stage 3 +552 ps including the select. The lane shell has
+279 ps, with the digit products as its longest stage. The form takes about a
fifth more cells than the mapped multiply (36,667 cells against 30,062 in
the lane shell).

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

Dependent start
---------------

With two dependent chains interleaved (the p and q halves of an RSA CRT
exponentiation), the lanes take one iteration of p and one of q in turn, so
each chain gets an iteration every 8 cycles. A chain then advances one
product per 120 + D cycles at 1,024 bits, where D is the distance from the
lane start L of the producer's last-iteration beat 0 to the lane start L' of
the consumer's beat 0. The lanes are fully busy only at D = 8, and every
cycle of D above 8 is an idle lane cycle per product of each chain. The
quotient loop does not enter this figure as long as it stays at or below 8.

On the tree before this change D is 17 and a chain advances every 137 cycles
(``mmul-figure-pair-chain-1024``). Word 0 of the result is written by the
resolve pipe at L+8, the preparation reads it from the per-slot register,
and the c pass, the m0 pass and the pick add nine cycles.

We bring D to 9 for every consumer whose B operand comes from its producer,
which covers the squarings and the window products of the RSA programs. The
arithmetic of a product is not touched. Three changes are needed.

- Word 0 ahead of the resolve pipe. In the window of the last iteration's
  beat 0, positions 0 and 1 of the result before the guard step are final at
  four or more lanes, including the a_s·b_j terms. A path beside quotient
  stage 1 (``msl_mmul_head``) adds the terms of both positions that the
  resolve pipe's first stage forms, with the radix-4 quotient q taken from
  the two low bits, and gives x0 = (T + q·N) / 4 mod 2^64 in cycle L+4. The
  four sums T + j·N are formed side by side and q selects one at the end,
  because q drives wide selects that would otherwise sit in front of the
  adder. Each half of the word takes q from its own form, T·n' mod 4 for the
  low half and -T·N mod 4 for the high half. The two agree for every odd
  modulus but not for an even one, so synthesis keeps two select drivers,
  each with half the fanout of a shared q.
- Start passes on the preparation multiplier. x0 is loaded into the
  operand register of the preparation multiplier at the end of L+4 for the
  c pass (c = x0·n'), ahead of any other pass. At L+6 the m0 pass is picked
  with c from the multiplier output and a0 either x0 (A from the same
  producer) or the loaded word 0 of A. m0 leaves at L+8 into the select
  stage, as a present m0 pass does.
- B words of iteration 0 from the resolve pipe. The consumer is picked at
  L+6 together with its m0 pass, before its rows are in, ahead of other
  candidates but not of a continuing beat. At D = 9 the words of beat j
  (words 4j to 4j+3) are in the resolve pipe's last stage in cycle L+8+j,
  either in its word buffer with the words emitted in that cycle or in the
  row output registers. The select stage takes them from there in
  iteration 0. The guard word b_s is needed by the last beat only, and in
  that cycle it is in the row output register of the row that holds word
  s, which the producer's last beat completes. The guard row is copied
  into the B store after iteration 0 has read it, so iteration 0 never
  takes b_s from the store. When A is the same producer, the quotient path
  of iteration 0 takes a_1 from word 1 of beat 0's B words, because the
  copy has not yet written A row 0. From iteration 1 on every word comes
  from the stores, written by the copy, which now also serves a consumer in
  RUN, and a slot in RUN is a candidate only once its rows are in.

The start is taken by the lowest-numbered consumer that names the producer as
its B source, is waiting for its c pass, and has A either loaded or from the
same producer. Every other consumer, and a start whose c pass or pick is
lost, keeps the present path: m0 waits in the slot's m register and the
consumer is picked once its rows are in. Which path a consumer takes depends
on the command sequence only, never on data.

A start m0 pass wins the preparation multiplier over a start c pass in the
same cycle. This happens whenever the last-iteration beats 0 of two
producers are two cycles apart, which is not limited to 256-bit chains. Two
interleaved P-384 chains meet it too, because their iterations of two beats
each put q's last beat 0 two cycles behind p's. The losing consumer starts at
D = 15 (256 bits) or 16 (384 bits). That moves its chain by six or seven
cycles, so the two chains are no longer two cycles apart and every later
start of both is at D = 9. In the measured pairs of chains the loss came
once per pair, on the first dependent product, and not on every product.

We did not delay the losing c pass by a cycle. At D = 10 the last streamed
beat would be selected one cycle after the producer's last rows have left
the row output registers, so the pipe would need a second pair of row
registers (1,024 flops) to hold them, for a cost that comes once per pair of
chains.

The checker asserts that x0 equals word 0 of the resolved row
(``head_matches_row``), that the resolve pipe's last stage or its row
outputs belong to the producer whenever a streamed beat is selected
(``stream_word_found``), and that the last streamed beat finds the
producer's row of word s at the row outputs (``stream_guard_found``). It
covers a start that wins its pick (``stream_start_taken``) and a streamed
b_s of one (``stream_guard_set``). The words themselves are checked through
the products, which the testbench compares with OpenSSL. Case
``mmul-bound-stream-guard`` of ``test-mmul`` fails unless at least one
streamed start of the dependent squarings from 2N - 1 takes a b_s of one.

At 16-bit words and two lanes the window of beat 0 holds too few positions,
so the start is built only at four or more lanes. ``test-mmul-w16`` and the
formal build keep the present path.

Chain schedules
---------------

Two interleaved 1,024-bit chains p and q, cycles from the lane start L of
p's last-iteration beat 0, with q four cycles behind p:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Cycle
     - Lanes
     - Start of p's consumer p'
   * - L to L+3
     - p, iteration 15, beats 0 to 3
     - accumulate of beat 0 at L+3
   * - L+4
     - q, iteration 15, beat 0
     - x0 formed, c pass picked
   * - L+5
     - q, beat 1
     - c pass digit products
   * - L+6
     - q, beat 2
     - c leaves, m0 pass picked, p' beat 0 picked
   * - L+7
     - q, beat 3
     - m0 pass digit products, p' address stage
   * - L+8
     - idle
     - m0, a0 and words 0 to 3 into the lane registers
   * - L+9 to L+12
     - p', iteration 0
     - words 4 to 15 from the pipe, one beat per cycle
   * - L+13 to L+16
     - q', iteration 0
     - q's start, four cycles behind
   * - L+17
     - p', iteration 1
     - quotient loop met with a cycle to spare

Each chain advances one product per 15·8 + 9 = 129 cycles, with one idle
lane cycle in every 129. Picking p' at L+5 would not bring this to 128. The
beat would be selected at L+7 for the lanes at L+8, but m0 reaches the
select stage only at L+8.

A 2,048-bit chain alone has eight beats per iteration, more than the
quotient loop, so it fills the lanes by itself. Its consumer starts at L+9
while the producer's last iteration runs from L to L+7, which leaves one idle
lane cycle. Beat j of iteration 0 again finds its words in the pipe in cycle
L+8+j. Iteration 1, however, is a candidate only once the copy has written
every B row, and the last ones leave the pipe with the producer's last beat.
It starts at L+20 rather than L+17, so the chain advances one product every
260 cycles, with four idle lane cycles per product
(``mmul-figure-chain-2048``). Making iteration 1 a candidate row by row
would bring this to 257. It is not built.

A 256-bit chain (the P-256 programs) has one beat per iteration. The
producer's iterations start at L-21, L-14, L-7 and L, and the consumer starts
at L+9, so a dependent product follows every 30 cycles. With D = 17 before
the start passes the same count gives 38.

Results below 2N
----------------

The digits, the iterations and R = 2^(64s+2) are unchanged. The start passes
compute m0 = a0·b0·n' mod 2^64 as the present passes do, and x0 is the word
the resolve pipe writes later. With A and B below 2N and N below 2^(64s),
the result (AB + MN) / R is below 4N²/R + N, which is below 2N because
4N < R. This holds for a modulus whose top word is all ones, and the
operands keep their guard word for values between 2^(64s) and 2N.

We did not take two other routes, for these reasons.

- Quotient pipelining with a premultiplied modulus Ñ = N·(-N^-1 mod 2^(64d))
  gives a result (AB + MÑ) / R whose digits in M reach 2^64 - 1, so the
  result is only below AB/R + Ñ, about 2^(64d)·N, whatever R is. Keeping
  [0, 2N) would need a final reduction, which the requirements exclude.
- A quotient loop of four cycles. m_(i+1) depends on m_i through a product
  with the low modulus words and then a product with n'. With the lane
  multipliers and the 16 by 16 digit products that is at least six cycles
  at 2.5 ns.

D = 8 would need m0 = x0²·n' one cycle after x0, or x0 a cycle sooner, and
the B words of beat j before the producer's beat j+1 has resolved them.
None of these fits the stage table, so the plan stops at D = 9.

``make synth-mmul`` times the x0 path in a shell (``msl_mmul_head_syn``)
that registers the window and modulus words and captures x0 in a register,
as the preparation multiplier's operand register does. With one q for the
whole word it had -444 ps of slack, two unbuffered cells that drive the
selects of q taking 2,261 ps of the path, and a first form with q's selects
in front of the carry-save tree had -1,124 ps. With a q of its own for each
half of the word it has +86 ps (6,628 cells), and its worst path is the
candidate adders rather than the selects. D stays at 9.

Abort and the clear of secrets
------------------------------

Abort, ``MUL_CLEAR``, function reset and reset clear in one cycle every flop
that can hold a job's value or control:

- slot states and pending bits, and the pick, address and select registers;
- the modulus cache and both n' words;
- the per-slot c, m, a, a_0 and b0 words and guard bits;
- the preparation, a·c and quotient multipliers with their tags;
- the lane pipelines and the beat records beside them;
- the accumulator window and bypass registers;
- the resolve pipe;
- the store's two row registers that hold a row taken from the resolve pipe,
  one for a copy and one for the drain;
- the drain's output and spare registers;
- every valid bit.

A streamed start holds a_1 in the beat records as word 1 of beat 0's B
words, from L+9 to L+12 of the producer's schedule, and then in the a·c
multiplier and the A word register beside it. Before L+9 it is only in the
resolve pipe. The clear wins over a write or a valid bit set at the same
edge. A RAM read in flight returns data into a select register that is
already cleared and does not load it.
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

``test-mmul`` raises an abort in each cycle from L to L+12 of a streamed
1,024-bit start (cases ``mmul-abort-start-1024-at-0`` to ``-at-12``). It
reads every data flop listed above in the cycle after the clear, and every
RAM row, valid bit and RAM output register once the scrub has finished.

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
   * - Idle lane cycles between independent 1,024-bit products
     - at most 1
     - 0
     - two or more products in flight
   * - Quotient loop
     - at most 7
     - 7
     - lanes 3, accumulate 1, quotient 3
   * - Two interleaved dependent 1,024-bit chains, cycles per product of
       each
     - at most 128
     - 129
     - 15 iterations at 8 and D = 9
   * - Dependent 1,024-bit start after the producer's last beat
     - at most 6
     - 6
     - D = 9, so 6 after beat 3 of the last iteration
   * - 256-bit chain, issue to dependent issue
     - at most 36
     - 30
     - three loops 21 and D = 9
   * - Lone 256-bit product, accept to write-back
     - at most 36
     - 41
     - loads 3, preparation 8, three loops 21, lanes and accumulate 4,
       resolve 4, write 1
   * - P-384 and P-521 products, lane beats
     - 2s²/8
     - 12 and 27
     - ceil(s/4) beats per iteration, against 9 and 20.25
   * - Lone dependent 2,048-bit chain, cycles per product
     - none
     - 260
     - iteration 1 waits for the last B rows
   * - Two interleaved P-384 chains, cycles per product of each
     - none
     - 44
     - five quotient loops of 7 and D = 9
   * - D of a start that loses its c pass
     - none
     - 15 and 16
     - 256 and 384 bits, once per pair of chains

The 128-cycle chain figure comes from the RSA-2048 CRT sign budget of
200,000 cycles. This plan misses it by one cycle per product, for the
reasons given under results below 2N. The lone 256-bit product is unchanged and misses as
before. ``test-mmul`` measures the chain figure in
``mmul-figure-pair-chain-1024`` (137 cycles on the tree before the start
passes), and ``test-engine-rsa`` measures the sign itself
(``rsa_sign_2048_budget``). The sign program writes every chain product to
the accumulator it does not read, because a product whose destination is its
own source waits at issue for the write-back of the product before it and so
misses its start. With that the sign ends its work at 195,905 cycles and its
program length is 196,500, against 217,570 and 218,000 before.

Modules
-------

``msl_mmul`` keeps the command accept, the quotient path glue, the lanes,
the accumulator, the resolve pipe, the drain and the modulus cache.
The registers and instances that the testbench and the constant-time proof
name (``cache_q``, ``n_prime_q``, ``lane_x_q``, ``beat_q``, ``win_info``,
``quot_tag_q``, ``a_word_q``, ``u_quot``, ``u_a_times_c`` and the other
``u_`` instances) stay at the top, so their paths are unchanged. The
loader is the exception: its queue pointers, which the proof bounds, are
now under ``u_slots.u_load``.

The rest sits in modules of its own. Each slot's control fields reach
``msl_mmul_issue`` and ``msl_mmul_prep`` as one record per slot
(``view_t``), and the events between the slot table, the issue stage, the
preparation and the stores travel as records too (``pick_t``, ``pass_t``,
``pass_done_t``, ``digit_start_t``, ``digit_t``, ``arrive_t``,
``copy_read_t``, ``copy_t``, ``row_read_t`` and ``word_read_t``). A unit that
reads only some fields of a record waives the unused-bit lint on that port.
The operand and digit words of a slot (b0, c, m, a and the guard bits) stay
in arrays of their own.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``msl_mmul_pkg``
     - slot and preparation states, target codes, row placement of a slot,
       the beat record (type ``beat_t`` of the class ``msl_mmul_beat``) and
       the slot records (class ``msl_mmul_slot``)
   * - ``msl_mmul_slots``
     - slot allocation and source match, every per-slot register, the
       loader (``msl_mmul_load``) with the placement of loaded rows, the
       copies (``msl_mmul_copy``) and the drain pick
   * - ``msl_mmul_store``
     - A, B and result RAMs (``msl_mmul_rows``, each with its valid bits and
       scrub), the read port shared by drain and copy, word 0 of each slot
   * - ``msl_mmul_t0``
     - t0 of the next frame in carry-save form from the window, used by the
       multiplier and by the quotient path's synthesis shell
   * - ``msl_mmul_quot``
     - quotient path from t0 in carry-save to m, with a·c as an input
   * - ``msl_mmul_add``
     - parallel-prefix adder used by the quotient path, the low
       multipliers and the digit products
   * - ``msl_mmul_digit``
     - 16 by 16 digit product from partial-product rows, used by the lanes,
       the quotient path and the low multipliers
   * - ``msl_mmul_issue``
     - pick, address and select stages, lane operands of a beat
   * - ``msl_mmul_copy``
     - copies of a producer's result rows into a consumer's operand rows
   * - ``msl_mmul_prep``
     - preparation passes (c and m0) on their own low multiplier, and the
       start passes of a consumer
   * - ``msl_mmul_head``
     - word 0 of a result from the window of its last iteration's beat 0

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
  terms in stage 3;
- the dependent start: word 0 ahead of the resolve pipe, the start passes,
  the B words of iteration 0 and a_1 taken from the resolve pipe, copies
  into a running consumer, and the three checker properties. At two lanes it
  is left out by design.

Every array above 4,096 bits in the multiplier is now in ``msl_ram_1r1w``
instances. The largest flop arrays left are the modulus cache (8 rows of 512
bits, 4,096 bits), the beat records of the lane pipeline (four of about 630
bits at 64-bit words) and the per-slot words (c, m, a, a_0 and b0, 14 words of 64
bits each).

Measured by ``test-mmul``: issue intervals 4.00 (256 bits) and 64.00
(1,024 bits), idle lane cycles 0, quotient loop 7, 256-bit chain 30 cycles
per dependent product, and a dependent 1,024-bit product starts 6 cycles
after its producer's last beat. A lone 2,048-bit chain takes 260 cycles per
product and two interleaved P-384 chains 44 each. Two interleaved chains
whose first last-iteration beats 0 are two cycles apart start one product
at D = 15 (256 bits) or 16 (384 bits). These figures have no target in the
requirements, and the cases compare them with the figures of this note. Two
figures miss: two interleaved dependent 1,024-bit chains advance one product
every 129 cycles (target 128), and a lone 256-bit product takes 41 cycles
from accept to write-back (target 36).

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

After the split of the top, ``make synth-mmul`` was run again for the modules
whose ports changed, each beside the same module from the tree before the
split on the same machine (the store alone has no run from before). The
quotient shell, the preparation and the issue modules keep their chip area
exactly.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Module
     - Worst (ps)
     - Register to register (ps)
     - Both before the split (ps)
   * - ``msl_mmul_quot_syn``
     - -51
     - -51
     - -51 and -51
   * - ``msl_mmul_prep``
     - -28,001
     - +157
     - -28,001 and +138
   * - ``msl_mmul_issue``
     - -10,885
     - -6,026
     - -8,781 and -6,299
   * - ``msl_mmul_slots``
     - -4,552
     - -3,684
     - -3,635 and -469
   * - ``msl_mmul_store``
     - -14,593
     - -203
     - not run

The slot control now holds the loader and the copies (area 2,180 against
1,934), so its run times the copy logic from the slot registers rather than
from input ports, through unbuffered slot-number fanout nets of up to 2 ns
each. The worst path of the preparation module starts at its slot record
inputs and crosses an unbuffered net, before and after the split.

With the digit products from partial-product rows and the unit port budgets
(half a period on each side), ``make synth-mmul`` gives the figures below on
this tree. The register-to-register misses of the issue stage, the slot
control and the store are unbuffered fanout, not logic depth: the issue
stage's address valid bit drives 2,050 loads (6.5 ns of its 8.5 ns path),
the store's copy parity bit and its inverse drive 513 loads each (1.9 ns of
2.7 ns), and the slot control's path crosses five nets of 33 to 251 loads
(4.6 ns of 6.2 ns). A second register or a copy of a select does not
survive synthesis, which merges flops with the same input. One-hot copy
selects in the store and a masked modulus row in the issue stage were tried
and made both worse (-650 and -7,442 ps), because the mapper put an
inverter with the whole fanout behind the new flops, so neither was kept.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Module
     - Worst (ps)
     - Register to register (ps)
     - Note
   * - ``msl_mmul_lane_syn``
     - +279
     - +279
     - 36,667 cells, +7 ps and 30,062 cells with the mapped multiply
   * - ``msl_mmul_quot_syn``
     - +237
     - +237
     - stage 1 +312, stage 2 +264, a·c digit products +237, stage 3 +552
   * - ``msl_mmul_head_syn``
     - +86
     - +86
     - 6,628 cells
   * - ``msl_mmul_issue``
     - -11,635
     - -6,026
     - unbuffered address valid bit
   * - ``msl_mmul_slots``
     - -5,549
     - -3,684
     - unbuffered slot-number nets
   * - ``msl_mmul_store``
     - -15,343
     - -203
     - unbuffered copy parity bit

Not built yet: the stream-in write of resolved rows into a subscribed
consumer ahead of its copy, a pick ahead of the consumer's last rows, and the
fused preparation.
