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
     - eight word banks, one RAM each
     - 54 rows x 8 x 64 bits, 8 macros
     - loads, stream-in, copy
     - quotient path (a_{i+1}), issue (a_i)
   * - B store
     - eight word banks, one RAM each
     - 54 rows x 8 x 64 bits, 8 macros
     - loads, stream-in, copy
     - issue (four words per beat)
   * - Result store
     - two RAMs by row parity
     - 2 x 34 rows x 512 bits, 16 macros
     - resolve (one row per parity per cycle)
     - drain, copy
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
accumulator rows for a small slot, 9 and 11 for a large one. The operand
rows hold s + 1 words (the guard word included). Word banks in the A and B
stores let a half row of four words be written (a streamed result) and a
single word be read (a_{i+1}) without masks on the wrapper.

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
   * - L+2
     - accumulator read
     - Bank addresses at the accumulator RAM inputs (formed at L+1)
   * - L+3
     - accumulate
     - Read-after-write bypass, 15-term carry-save update per window word,
       write of the six banks, window registers
   * - L+4
     - quotient A
     - t0 from the window (five terms to two), digit products of t0·n'
   * - L+5
     - quotient B
     - Carry-save reduction of those products and the word a_{i+1}·c, which
       a separate low multiplier has formed since L
   * - L+6
     - quotient C
     - Carry-propagate add, into the lane input registers of the next
       iteration and the slot's m register
   * - L+4 to L+7
     - resolve
     - Last iteration only: terms, word sums, carry-select, ripple and rows
   * - L+8
     - write
     - Result row into the result store, and into a consumer's A or B store
       when one is subscribed. A ``MUL_AB`` row goes on to the operand RAM in
       the same cycle when the drain is free

The quotient loop stays at seven cycles (L to L+7), because the old operand
register stage of the quotient path is now spent on t0 and the digit
products, and the a·c product is formed ahead. The third stage that missed
2.5 ns by 1,375 ps (a 30-term reduction and a 64-bit add in one cycle) is
split into stages B and C. Stage A is the slowest left: three full-adder
levels and a 16 by 16 multiply, about 1.9 ns at the slow corner.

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

- the slot booked for this cycle;
- the next beat of the iteration under way, so that an iteration's beats
  stay consecutive (the resolve pipe keeps carries between them);
- a ready slot, round robin, the slots in their second half of iterations
  before the others.

A booking is made when a beat that triggers a quotient is picked: its slot is
due seven cycles later, exactly when the digit leaves stage C. The first
iteration is booked when its m0 pass starts. Bookings come from at most one
beat per cycle at a fixed offset, so two never fall on one cycle. A booked
slot that finds an iteration still under way waits, and its digit is taken
from the slot register instead of stage C.

Preparation of a product (c = b0·n', then m0 = a0·c) runs on its own low
multiplier of four stages as soon as b0 and a0 are in, from the load data or
from a streamed producer.

Dependent products
------------------

At accept, a source that is the destination of a ``MUL_AB`` still in a slot
is matched, as before. The first consumer per side (A or B) of a producer
subscribes to its result and gets the rows written into its own store as
they leave the resolve pipe, with the stream-in write of each row counted
like a loaded row. Word 0 of the result goes straight to the consumer's
preparation. A later consumer, or one that arrives after the first row has
left, copies the rows from the result store at a lower priority than the
drain. The producer keeps its slot in HOLD until every copy is done.

Two products can meet on one store: a load arriving for product X and a row
streaming into product Y. The stream-in write lands at a fixed cycle that is
known at resolve stage r1, four cycles ahead, so the loader does not request
a row whose data would arrive in that cycle and asks again a cycle later.

Abort and the clear of secrets
------------------------------

Abort, ``MUL_CLEAR``, function reset and reset clear in one cycle: slot
states, bookings, the pick, address and select registers, the quotient and
resolve pipes, the drain and the valid bits. A RAM read in flight returns
data into a select register that is already cleared and does not load it.
A product's accumulator rows are invalidated at its last write, its operand
and result rows when the slot goes free. The unit is idle again in the cycle
after the clear, as now, so the engine's done comes at the same cycle count.

The valid bits make the old rows unreadable at once. A background pass then
writes zeros into every row whose bit is clear, one row per RAM per cycle,
and reads each row back so that the macro's output register holds zeros as
well. It gives way to every functional write, never holds idle low, and
finishes within 64 cycles of an idle unit.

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
     - three products in flight
   * - Quotient loop
     - at most 7
     - 7
     - lanes 3, accumulate 1, quotient 3
   * - 256-bit chain, issue to dependent issue
     - at most 36
     - 36
     - word 0 streamed to preparation
   * - Lone 256-bit product, accept to write-back
     - at most 36
     - 41
     - loads 3, preparation 8, three loops 21, lanes and accumulate 4,
       resolve 4, write 1
   * - Dependent 1,024-bit start after the producer's last beat
     - at most 6
     - 13
     - word 0 resolved 8 cycles after the producer's last-iteration beat 0,
       then preparation 8

Two figures miss by plan. The lone product pays for two dependent word
products before its first beat and for three quotient loops, so 36 needs a
loop of five cycles or a preparation that overlaps the loads. The dependent
1,024-bit start waits for word 0 of the result and then for c and m0. A
fused preparation (a0·b0·n' as one reduction from carry-save a0·b0) saves
one cycle in each.
