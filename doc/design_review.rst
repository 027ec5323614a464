Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second reading of the
plan against the requirements added cases S1 to S5. Each row below gives the
failing case, its severity, the fix that is now part of the design or the
specification, and the test or run that covers it. A test is named by its make
target and by the case or verdict name of its bench, and a bound checker's
assertion by its label. Targets that ``make ci`` does not run are marked
outside CI. Where a row has no test, or covers only part of its case, the cell
says what is left out. A row whose feature is not built yet says so, and the
feature is listed in the README's known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - X25519 blinded by r times 8l gives a wrong result for u on the twist,
       whose order is 4l'. r = 0 hides it and the ladder check still passes
     - high
     - Blind with r times 8ll', so the multiple annihilates both groups, and
       run the ladder over 573 bits
     - ``test-engine-x25519`` group ``x25519_twist`` (u = 2 with r = 0 and
       all-ones). ``test-engine-x25519-sweep`` (outside CI) adds u = 2 with a
       random r and two random twist points, each with r = 0, all-ones and
       random. ``test-ucode-model-x25519`` runs u = 2 and two random twist
       points with all three blinding words. ``test-top-long`` ct_x25519
       (outside CI) takes u = 2 and the same two twist points at the ports in
       every pairing with r = 0, all-ones and random
   * - R2
     - A subtraction that selects by the sign of a - b + 2N always takes
       a - b + 2N, so 5 - 3 gives 2N + 2 and the next product leaves [0, 2N)
     - high
     - Add returns a + b - 2N when not negative, else a + b. Subtract returns
       a - b when not negative, else a - b + 2N
     - ``test-addsub`` and ``test-addsub-w16`` cases ``add_*``, ``sub_*`` and
       ``dbl_*`` with a = b, a = 0, b = 2N - 1 and both 2N - 1 at every size.
       The ``msl_mmul_chk`` assertion ``result_below_twice_modulus`` checks
       every product in the multiplier and engine benches
   * - R3
     - The RSA window loop rewrites T_p 35 to 70 cycles after a product that
       streams T_p as B issued, so every CRT sign ends FAULT
     - high
     - Read locks held until each unit's last read, writers stall, and an
       assertion checks that no write hits a locked register
     - ``test-seq`` case ``rsa_public_rsa2048``, the bench's write-after-read
       program (``dv/unit/engine/ucode/war.py``), and ``test-engine-rsa``,
       where every window's scan rewrites the register that the last product of
       the window before reads as A. In both the ``msl_engine_chk`` assertion
       ``no_write_to_locked_register`` fails on a write to a register that a
       command in flight has still to read
   * - R4
     - An operand split at a 4 KiB boundary is read as two bursts with
       different IDs, the second returns first, and the most significant word
       first range check sees words out of order
     - high
     - Every read burst of one job's staging uses one ID
     - ``test-dma`` case ``read_fields`` (a fifth of the fields cross 4 KiB,
       and the memory returns bursts of different IDs in random order).
       ``test-top`` sign (operands crossing 4 KiB, reordered responses) and
       cross_page (eight jobs of four opcodes from four functions staging at
       once, every input across 4 KiB, responses reordered across IDs, one ID
       per job's input reads)
   * - R5
     - A job checks slot 7 at decode, the PF zeroizes or reloads slot 7 while
       the job waits, and the job signs with zeros or another tenant's key
     - high
     - Per-slot generation recorded at decode and re-checked at copy grant and
       last beat, KEY_REVOKED on mismatch, KEY_LOAD onto a valid slot refused
     - ``test-keystore`` case ``zeroize_copy`` (a zeroize, and a zeroize
       followed by a reload for the same owner, between decode and copy, both
       ending KEY_REVOKED). ``test-dispatch`` case ``key_load`` (KEY_LOAD onto
       a valid slot refused). ``test-top`` keyslot (zeroize and reload while
       slot jobs wait). A zeroize during the copy itself cannot be aimed at
       from the ports
   * - R6
     - A KEY_LOAD for slot 7 with mask {3} survives the FLR of VF 3 and later
       makes the slot valid for the next tenant
     - high
     - KEY_LOAD reserves the slot at decode (LOADING, target mask), and a
       zeroize, FLR of a masked function or tamper cancels it with
       KEY_REVOKED
     - ``test-keystore`` case ``key_load_races`` (a zeroize and an FLR of the
       target function against a KEY_LOAD whose read is held, both ending
       KEY_REVOKED). ``test-dispatch`` case ``rsa_load_stops`` (an RSA KEY_LOAD
       stopped by a falling enable, a PF FLR, tamper and an FLR of a target
       function, in the program and in the slot write, each leaving the slot
       empty). ``test-top`` keyslot (FLR and zeroize during KEY_LOAD)
   * - R7
     - Queue 5 is disabled with jobs in flight and rebound, and the old jobs
       write completions into the new ring. On ERROR, younger jobs leave a
       hole or hold job-table entries for ever
     - high
     - Disable stops fetching only, IDLE status, base, size and binding writes
       only while disabled and IDLE, and after a completion-write error the
       remaining jobs retire without completions and are counted
     - ``test-qm`` cases ``qm_stop_in_flight`` (a queue disabled with jobs in
       flight fetches no more and completes the fetched ones) and
       ``qm_cpl_error`` (younger jobs retire without completions and DROPPED
       counts them). ``test-top`` disable_rebind (base and binding writes
       refused while a descriptor fetch is outstanding, then a rebind once
       IDLE) and cpl_error
   * - R8
     - With an 8-cycle quotient loop and a RAM round trip between dependent
       products, RSA-2048 CRT sign needs 197,000 to 204,000 cycles
     - high
     - Quotient loop of at most 7 cycles, result forwarding into dependent
       products, verify with e in 2-bit windows
     - ``test-mmul`` cases ``mmul-figure-quotient-loop-256`` and ``-1024``
       (against 7 cycles), ``mmul-figure-dependent-start-1024`` and
       ``mmul-figure-pair-chain-1024`` (two interleaved 1,024-bit chains
       against 128 cycles, which fails at 129 and is a known issue).
       ``test-engine-rsa`` verdict ``rsa_sign_2048_budget`` checks the RSA-2048
       CRT sign at the engine ports against 200,000 cycles. The program's fixed
       length is 196,500 cycles (end of work 195,905)
   * - R9
     - 256-bit products missed their latency and issue interval with eight
       product slots and an 8-cycle loop
     - medium
     - Loop of at most 7 cycles and forwarding, ten slots for products up to
       576 bits
     - ``test-mmul`` cases ``mmul-figure-interval-256`` and ``-1024`` (issue
       interval against 4 and 64 cycles), ``mmul-figure-quotient-loop-256`` and
       ``-1024`` (against 7), and ``mmul-figure-latency-256-chain`` and
       ``mmul-figure-latency-256-alone`` (against 36, where the second fails
       and is a known issue)
   * - R10
     - Verify accepts (r + n) times Z unconditionally, so a crafted r' with
       x = r' + (p - n) passes
     - medium
     - Take the (r + n) branch only when r < p - n, a public compare
     - ``test-ucode-model`` (P-256) and ``test-ucode-model-nist`` (P-384 and
       P-521), case ``r_plus_n_crafted`` of the model's verify cases.
       ``test-engine-ec`` takes case ``r_plus_n_crafted`` of the verify edge
       file at P-256 only, and ``test-engine-ec-p384`` and
       ``test-engine-ec-p521`` (outside CI) at the other curves. ``test-top``
       ec_verify (r = x(R) + p - n refused and x(R) above n accepted at P-256),
       and ``test-top-long`` curves (outside CI) at every curve
   * - R11
     - An RSA-4096 job at the head of a queue keeps later finished jobs of the
       queue in the job table until no queue can fetch
     - medium
     - Per-queue cap on job-table entries (reset 4), dispatch to the context
       that starts soonest by the engines' public remaining cycles
     - ``test-qm`` case ``qm_caps``. ``test-dispatch`` cases ``assignment`` (a
       new job goes to the engine that frees a context soonest) and
       ``long_job`` (a job waits for a medium engine rather than take the
       context behind a long job, four-engine build only). ``test-top``
       long_beside (RSA-4096 public jobs, each followed in its queue by short
       jobs, beside P-256 signs of two other functions). The long job is
       RSA_PUBLIC, and the run has not been repeated with RSA-4096 signs
   * - R12
     - Zeroizing 32 slots at 512 bits per access takes 1,536 cycles
     - medium
     - Four row groups with separate enables zeroized together, 384 cycles
     - ``test-keystore`` case ``zeroize_time`` (all 32 slots full, cleared by
       command and by PF FLR, checked against 512 cycles, 387 and 391 cycles
       measured) and the ``msl_keystore_chk`` assertion
       ``zeroize_within_bound``
   * - R13
     - A two-operand add on 512-bit slices needs 16 bank reads per cycle
     - medium
     - One-operand operations at 512 bits per cycle, two-operand operations
       read their operands in two cycles per slice unless one comes from the
       multiplier
     - ``test-addsub`` cases ``throughput_copy_256`` (one-operand commands one
       a cycle) and ``throughput_add_256`` (two-operand commands at most one
       every 2 cycles), and the ``msl_opram_chk`` assertion
       ``one_read_per_bank``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A job ends early in staging (bus error or failed range check) while
       other reads of its operands are still outstanding. Its context is
       zeroized and given to the next job, and the late beats land in the new
       tenant's operands
     - high
     - The job's remaining read data is voided, and its context, ID and
       completion are held until every read response has returned
     - ``test-dma`` case ``void`` (a voided ID stays busy until its last beat,
       and no word of a voided request reaches the client). ``test-dispatch``
       case ``early_end`` (a read error while the memory keeps the voided ID
       busy for 300 more cycles, and the job must not end before then). An
       early end by a failed range check with reads still outstanding is not
       aimed at
   * - S2
     - ``flr_done`` pulses while a write of the function waits for its
       response, and the write is later translated through the next tenant's
       mapping
     - high
     - The DMA acknowledges a function reset only after every issued write
       burst of the function has its response, so ``flr_done`` waits for it
     - ``test-dma`` cases ``flr``, ``flr_cpl`` and ``flr_set`` (a set raised
       with write bursts of its functions awaiting B, and the bench fails an
       ack while any of them lacks its response)
   * - S3
     - A P-521 point coordinate x + p is below 2p and passes the curve check,
       and an inline d = 0 gives an all-zero result with SUCCESS
     - high
     - Staging checks every NIST-curve input coordinate below p and every
       inline private key 0 < d < n
     - ``test-dispatch`` cases ``key_load`` (inline and KEY_LOAD d = 0 and d =
       n) and ``range_edges`` (P-521 x + p refused, ECDH inline d = 0 refused,
       every bound - 1 and bound). ``test-top`` sign (inline d = 0, n, n + 1
       and all-ones), ecdh ((x + p, y) and (x, y + p) at P-521, inline d = 0 at
       every curve) and ec_verify ((Qx + p, Qy) and (Qx, Qy + p) at P-521)
   * - S4
     - RSA primes stay in the multiplier's modulus cache after done, FLR and
       tamper, and blinded exponents stay in the scalar unit
     - high
     - The engine clears the modulus cache, accumulators, forwarding
       registers and scalar registers at every done and abort
     - ``test-mmul`` as for M6. ``test-scalar`` and ``test-addsub`` cases
       ``residue_*`` (nothing of a job left after the clear at its end and
       after aborts where an FLR or tamper meets it), with the
       ``msl_scalar_chk`` assertions ``clear_leaves_no_*`` and the
       ``msl_addsub_chk`` assertions ``wipe_leaves_no_*`` in every bench that
       holds the units. ``test-seq`` cases ``abort_300``, ``abort_601`` and
       ``reset_mid_job``. That the sequencer sends the clears at every done is
       not checked by a test
   * - S5
     - A completion ring filled completely has head equal to tail both when
       full and when empty, so the queue hangs or overwrites unread entries
     - high
     - The CQ head doorbell is a ring index, and written-but-unread plus
       reserved completions never exceed size - 1
     - ``test-qm`` case ``qm_full_ring`` and ``test-top`` rings (4-entry ring
       filled and drained over several passes)

Multiplier rebuild
------------------

The plan of the rebuilt multiplier (``doc/multiplier.rst``) was reviewed the
same way, with concrete cases worked through a lane-cycle model of the plan.
Rows M1 to M3 are figures that miss by the plan's structure and are listed in
the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A dependent 1,024-bit product starts 13 cycles after its producer's
       last beat by plan, with a floor of 8, and two interleaved CRT chains
       idle about 4 lane cycles per product
     - high
     - Known miss, stated in the plan with the RSA-2048 figure at risk.
       Streamed rows, a short word-0 path and a fused preparation are the
       route. Copies now follow the resolve row by row (14 cycles).
       Stream-in writes are not built
     - ``test-mmul`` cases ``mmul-figure-dependent-start-1024`` (start of a
       dependent product after its producer's last iteration, against 6 cycles)
       and ``mmul-figure-pair-chain-1024`` (two interleaved chains against 128
       cycles, which fails and is a known issue)
   * - M2
     - The 256-bit chain is 37 cycles by the plan's own stage counts
     - medium
     - Budget corrected. 36 needs the fused preparation
     - ``test-mmul`` case ``mmul-figure-latency-256-chain``
   * - M3
     - A lone 256-bit product cannot reach 36 cycles with a 7-cycle loop
     - medium
     - Known miss with its structural best (about 38 fused), no RTL attempt.
       The drain reads the result RAM from the cycle the last row is
       resolved, so the move to RAM adds no cycle (41)
     - ``test-mmul`` case ``mmul-figure-latency-256-alone`` (fails)
   * - M4
     - Two bookings for one cycle overwrite each other and a product hangs
     - high
     - No booking table. A slot is a candidate from the cycle its digit or
       m0 pass starts until it is picked
     - ``test-mmul`` batches (``mmul-<bits>-full`` and ``-short``,
       ``mmul-stall-*``) and ``mmul-stream-256`` (120 independent 256-bit
       products back to back). A product that never completes fails its case
   * - M5
     - A booked slot ahead of a running iteration splits it and breaks the
       resolve carries
     - medium
     - The next beat of the running iteration always goes first
     - ``test-mmul`` and ``test-mmul-w16`` batches at every size, whose
       results are compared with OpenSSL
   * - M6
     - The clear leaves the modulus cache, n', slot words, window, bypass and
       pipeline flops, and nothing is cleared at done
     - high
     - Every such flop is in the one-cycle clear. Every program ends with
       ``MUL_CLEAR``
     - ``test-mmul`` cases ``mmul-clear`` and ``mmul-clear-after-batch`` (cache
       words after ``MUL_CLEAR``), and ``mmul-secrets-after-clear``,
       ``mmul-secrets-after-done``, ``mmul-after-abort-secrets``,
       ``mmul-after-reset-secrets`` and ``mmul-abort-*-secrets`` (every RAM
       word, valid bit and data register after the scrub). That every job ends
       with the clear is not checked by a test
   * - M7
     - Scrub reads take a port and give a job timing from the job before
     - medium
     - The scrub reads and writes only in cycles without a functional access
     - ``test-seq`` verdict ``sign_constant_cycles`` (one program end over the
       P-256 sign cases, each started after a different job). Whether a scrub
       was still running when a sign started is not checked
   * - M8
     - A copy and a load or stream-in write one store in the same cycle
     - medium
     - One writer per store per cycle. A copy reads a cycle before it writes
       and waits when the loader's pipe shows a load for the same store in
       the write cycle
     - ``test-mmul`` batches with forwarded operands and read stalls, and the
       ``msl_mmul_chk`` assertion ``copy_misses_loads``
   * - M9
     - The split quotient stage B is not shown to close
     - medium
     - Built as t0 resolved in stage 1, a·c formed ahead on its own low
       multiplier, products packed to eight terms, prefix adds. The loop
       stays at 7 cycles
     - ``make synth-mmul`` (``msl_mmul_quot_syn``, unplaced), which on this
       tree meets with the digit products written as partial-product rows, a
       carry-save tree and a prefix add (+264 ps in stage 2, +237 ps in the
       a·c multiplier). ``test-mmul`` cases
       ``mmul-figure-quotient-loop-256`` and ``-1024`` (against 7 cycles)
   * - M10
     - The first beat writing an accumulator row meets the next beat's read
       while the valid bit is clear
     - low
     - The bypass wins over the valid mask, and the clear wins over a set
     - ``test-mmul`` cases ``mmul-acc-bypass`` and ``mmul-acc-bypass-taken`` (a
       product whose bank reads take the bypass, with its result checked). The
       abort cases find a valid bit left set after a clear, but no case aims a
       clear at the cycle of a set
   * - M11
     - Registered write enables fire in the abort cycle
     - low
     - Port writes and events are gated with abort. An internal row written
       then stays invalid and is scrubbed
     - ``test-mmul`` cases ``mmul-abort-*`` (no write or event in the 60
       cycles after an abort) and the ``msl_mmul_chk`` assertions
       ``abort_silences_ports`` and ``abort_clears_state``
   * - M12
     - A consumer accepted in the cycle its producer goes free copies
       invalid rows
     - low
     - None needed. The consumer is counted at that edge and the producer
       goes to HOLD
     - ``test-mmul`` batches, which meet the case at random without aiming at
       it, and ``mmul-abort-hold`` (an abort with a product in HOLD)
   * - M13
     - Sizes that are not a multiple of four words waste lane beats
     - low
     - Stated limit (P-384 12 beats against 9, P-521 27 against 20.25)
     - No test. The row states a limit of lane use, with no behaviour to
       check
   * - M14
     - A copy that follows the resolve reads a producer row before it is
       written, or a reallocated slot keeps the row count of its last
       product and a consumer copies stale rows
     - high
     - The copy stalls on a row at or past the producer's count until the
       producer is done. The count is cleared at allocation and changes
       only in a cycle that writes a result row
     - ``test-mmul`` batches with forwarded operands at every size, and the
       chains ``mmul-chain-256``, ``-1024`` and ``-2048``
   * - M15
     - With the result rows in RAM, the drain and a copy read one result
       RAM in the same cycle
     - medium
     - Rows are split by parity over two RAMs. The drain reads first and a
       copy of a row of the same parity waits a cycle
     - ``test-mmul`` batches with forwarded ``MUL_AB`` operands, and the
       ``msl_mmul_chk`` assertion ``copy_misses_drain``
   * - M16
     - With the copy's write a cycle after its read, the consumer's done bit
       is set a cycle late and the copy picks the same consumer again
     - high
     - The pick passes over the consumer whose last row is being written
     - ``test-mmul`` batches with forwarded operands at every size, and the
       chains at 256, 1,024 and 2,048 bits
   * - M17
     - Reads from the result RAMs put the drain's first row and a copy of
       finished rows a cycle later than the flop rows, and the RSA public
       program at 2,048 bits runs past its fixed length
     - high
     - The drain takes a product as its last row is resolved, or as the last
       row of the product before leaves, and a copy reads row 0 in the cycle
       of its pick
     - ``test-engine-rsa`` verdict ``rsa_padding_public_2048`` (the RSA public
       program at 2,048 bits ends inside its fixed length) and the
       ``msl_seq_chk`` assertion ``no_run_past_program_end``. ``test-mmul``
       case ``mmul-figure-latency-256-alone`` (41 cycles against 36, a known
       issue)
   * - M18
     - Results below 2N were unproven in one configuration. With four small
       slots of four words and no large slot (16-bit words, two lanes), the
       last slot's rows end at the top of the operand, result and
       accumulator stores. The end of its row range wraps to zero, so its
       allocation clears no valid bit, a product there reads the rows of the
       one before, and ``result_below_twice_modulus`` fires. The checker was
       right. No store of the shipped or proof configurations holds a power
       of two rows, so they were not affected
     - medium
     - The row range of the valid-bit clear is compared at 32 bits in
       ``msl_mmul_rows`` and ``msl_mmul_acc``
     - ``test-mmul-bound`` (that configuration, random and edge products of
       one to four words). ``test-mmul`` and ``test-mmul-w16`` cases
       ``mmul-bound-*``: moduli with the top word all ones or only its top
       bit set, every pair of 0, 1 and 2N - 1, and four dependent squarings
       from 2N - 1, at 256 to 4,096 bits (to 521 at 16-bit words)

Dependent start
---------------

The plan of the dependent start (``doc/multiplier.rst``, sections "Dependent
start", "Chain schedules" and "Results below 2N") was reviewed by a reviewer
who had no part in it and read only that document. The cases were worked by
hand and through a small pick and lane model of the chains: two interleaved
1,024-bit squaring chains, a 2,048-bit chain, the 256-bit chains of the P-256
programs, aborts during a start, and moduli whose top word is all ones. The
figures 129 (two 1,024-bit chains) and 30 (a 256-bit chain) follow from the
schedule, the bound below 2N holds (checked at 4 to 64 words with 300 moduli
per size), and which path a consumer takes depends on the command sequence
only. The RSA-2048 sign fits 200,000 cycles up to 131 cycles per chain
product. The rows below are the faults found and what was done about each.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The chain schedule has three stages from pick to lanes (pick L+6,
       address L+7, select L+8, lanes L+9), the pipeline table four (pick,
       address, read, select). With four stages the start reaches the lanes
       at L+10 (130 per product). With a short path for streamed beats, a
       normal-path beat picked at L+5 and the streamed beat picked at L+6
       meet in one lane cycle
     - medium
     - The RTL has three stages for every beat (pick, address, select), and
       the pipeline table was wrong. The table now gives pick at L-3. A pick
       at L+5 would need m0 a cycle sooner, so the chain figure stays at 129
     - ``msl_mmul_chk`` asserts ``pick_reaches_lanes`` and
       ``lanes_follow_pick`` in every ``test-mmul`` and ``test-mmul-w16``
       case. ``test-mmul`` case ``mmul-start-beside-product-256`` runs a
       256-bit chain beside an independent product at 16 issue delays, and
       its verdict ``-contest`` fails unless the start meets another
       candidate at its pick (2 of 16 did)
   * - D2
     - The streamed B words of iteration 0 are words 0 to s - 1. The guard
       word b_s of a producer result at or above 2^(64s) is not named as a
       source, and the B store's guard row is copied after iteration 0's
       last read
     - medium
     - The RTL already took b_s for the last streamed beat from the row
       output that holds word s. The other streamed beats now carry zero in
       place of b_s, which they never read, and the note names the source
     - ``stream_guard_found`` (asserted) and ``stream_guard_set`` (cover).
       ``test-mmul`` case ``mmul-bound-stream-guard`` fails unless a
       streamed start of the dependent squarings from 2N - 1 takes a b_s of
       one (6 of 30 did)
   * - D3
     - The clear on abort does not list the store's row register that holds a
       row taken from the resolve pipe for the drain, nor where a_1 is held
       from L+8 to L+12 of a streamed start
     - medium
     - Both were already cleared in the RTL. The list now names them, and
       the beat records beside the lanes that hold a_1
     - ``test-mmul`` cases ``mmul-abort-start-1024-at-0`` to ``-at-12``, and
       ``mmul-abort-start-256-at-*`` in ``test-mmul-w16`` (every data flop in
       the cycle after the clear, then the RAMs after the scrub)
   * - D4
     - A 2,048-bit chain alone: iteration 1 of the consumer is a candidate
       only once its rows are in, so it starts at L+20 and a product takes
       260 cycles, not 257
     - low
     - Not fixed. The note states 260
     - ``test-mmul`` case ``mmul-figure-chain-2048`` (260 over three
       products)
   * - D5
     - A c pass that loses the preparation multiplier to an m0 pass falls
       back to the present path (D = 17). This is not limited to two 256-bit
       producers: two interleaved P-384 chains meet it on every product,
       and a 256-bit dependent product then takes 38 cycles
     - low
     - Not fixed. Measured, the loss comes once per pair of chains, with
       D = 15 (256 bits) or 16 (384 bits), and moves the chains apart so
       that every later start is at D = 9. The note states these figures
     - ``test-mmul`` cases ``mmul-figure-pair-chain-384``,
       ``mmul-figure-start-distance-384-pair``,
       ``mmul-figure-pair-chain-256`` and
       ``mmul-figure-start-distance-256-pair``
   * - D6
     - The figure before the change for a 256-bit chain is 38 by the
       document's own numbers, not 36, and the 128-cycle target is stricter
       than the sign needs (131)
     - low
     - The note now gives 38. The 128-cycle target is the requirement's
       and stays
     - No test. The row corrects figures of the multiplier note

Function reset sets
-------------------

The change from one function reset at a time to sets of functions was
reviewed by a reviewer who had no part in it and read only the specification's
sections on function reset, tamper, key slots, completions and requests that
meet, and the reset bus. The cases were two FLRs one cycle apart, all 63 VFs
at once with a request one cycle after the set started, a KEY_LOAD whose
target mask meets the set, a PF FLR during a set of VFs, FLR and tamper in
one cycle, a falling enable during a set, repeated FLRs, and an access in the
first cycle after ``flr_done``.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - f requested at t - 1 and g at t: a set of 1,000 cycles, a cycle of
       ``valid`` low, and g's set of 1,000 cycles put ``flr_done[g]`` at
       t + 2,000 or later. The text also did not say whether a set waits for
       the write responses of its bursts
     - high
     - The specification says a set ends when every write burst of its
       functions has its response, with ``flr_done`` in that cycle, and
       budgets a set at 999 cycles. The register block pulses ``flr_done``
       in the cycle of the last acknowledgement
     - ``test-regs`` case ``regs_set_budget`` (a request in the first cycle of
       a 1,000-cycle set gets its ``flr_done`` within 2,000 cycles) and the
       ``msl_regs_fnrst_chk`` assertion ``done_at_last_ack``. ``test-dma``
       cases ``flr`` and ``flr_set`` (no ack while a write of the set awaits
       its response). ``test-top`` cases ``flr_stagger`` and ``flr_meet``
       (1,014 cycles worst)
   * - F2
     - The memory bound applies to each beat, so the delays of a voided
       read's beats and of zero-strobe beats queued behind other bursts add
       up, and an AR or AW waiting for its ready cannot be withdrawn. The
       bound does not cap a set
     - high
     - The specification bounds each burst at 300 cycles from its AR or AW
       request, waits behind other bursts included, and derives a set of at
       most about 935 cycles from it (outstanding bursts, then the set's
       unissued ones, then the dispatcher's context clear)
     - No test at the bound, because no bench holds every burst for 300 cycles
       with all of them outstanding. ``test-dispatch`` case ``flr_set_worst``
       measures the dispatcher's part, an ack 138 to 142 cycles after the
       memory releases the last voided beat or held write data
   * - F3
     - After a set, a job of another function that takes a freed AXI ID can
       receive the data of a voided read of the reset function
     - high
     - The DMA keeps an ID busy until the last beat of its voided reads
       returns, and a client starts no read on a busy ID. The specification
       now says so
     - ``formal-dma`` assertion ``voided_id_silent`` (no word of a voided ID
       reaches a client, bounded at 11 cycles on reduced sizes). ``test-dma``
       case ``void`` and the ``msl_dma_chk`` assertion
       ``read_word_of_open_request``. The harness assumes that no client starts
       a read on a busy ID, and the dispatcher's side of that rule is not
       asserted
   * - F4
     - FLR one cycle after a completion's AW handshake: the section on
       function reset sends its W beats with zero strobes, the table of
       requests that meet finishes the completion, and with tamper in the
       same cycle a third outcome is allowed
     - medium
     - The texts now agree. A completion write begun up to the request is
       finished, its beat carries the completion only if valid by the
       set's first cycle and goes out with zero strobes after it, and its
       status follows the tamper rule. No completion write of the function
       is begun after the request, which the queue manager now holds
     - ``test-qm`` case ``qm_cpl_reset_waits`` and the ``msl_qm_chk`` assertion
       ``completion_not_while_waiting`` (no completion begun while the reset
       waits). ``test-dma`` case ``flr`` sends the rest of a reset function's
       writes with zero strobes, and ``flr_cpl`` answers every completion write
       of a reset function once. A completion whose AW handshake comes one
       cycle before the FLR is not aimed at
   * - F5
     - PF and VF 5 in one set, ``flr_done[5]`` before ``flr_done[0]``: an
       access to VF 5's page between them was both served and refused by
       the text
     - medium
     - The text says an access is served after ``flr_done[f]`` unless an FLR
       of f or of the PF waits or is in service, counted from the address
       handshake, as the register block does
     - ``test-regs`` cases ``regs_sets_meet`` (a VF page refused while a PF FLR
       waits) and ``regs_access_after_set`` (an access in the first cycle after
       ``flr_done`` is served). ``test-top`` case ``reset_alone`` (a register
       access and a doorbell in the first cycle after each kind of reset). An
       access to VF 5's page between ``flr_done[5]`` and ``flr_done[0]`` is not
       aimed at
   * - F6
     - A falling enable of g while another set is in service: the waiting
       rules name resets only, so it is not stated whether g's jobs write
       completions while g waits, a rising enable before g's set can fetch a
       job the set then drops, and tamper during g's set has no rule for g's
       jobs
     - medium
     - A falling enable waits and is served like a reset request. While it
       waits the function is not fetched, even if the enable rises again, and
       begins no completion write. A completion whose CQ slot was already
       taken is written after the set without an interrupt. Tamper adds no
       completion for the function. The queue manager holds such a completion
       at its request, as for an FLR
     - Not tested for a falling enable that waits. ``test-qm`` cases
       ``qm_cpl_held_behind_reset`` and ``qm_cpl_reset_waits`` cover the
       same hold for FLRs that wait, and ``qm_flr_and_disable_set`` a disable
       served in a set. ``test-top`` cases ``meet_enable_rise`` (the enable
       rising while the disable waits and while it is in service),
       ``meet_disable_cpl`` (a completion begun before the disable) and
       ``meet_disable_tamper``. A completion kept over a disable and then met
       by an FLR is not reached
   * - F7
     - PF FLR and a falling enable of VF 5 in one cycle: the table kept VF
       5's registers and slots, the PF FLR text resets them
     - low
     - The table says the FLR applies when f is the PF, as the register
       block does
     - No test puts a PF FLR and a falling enable in one cycle. ``test-regs``
       cases ``regs_function_reset`` and ``regs_sets_meet`` check that a PF FLR
       set is an FLR of every function, as does the ``msl_regs_fnrst_chk``
       assertion ``pf_flr_takes_every_function``
   * - F8
     - A KEY_LOAD whose target mask meets the set: the text does not say when
       its engine aborts and its context is cleared relative to its
       completion and to ``flr_done``, what a KEY_LOAD decoded during the set
       ends with, or whether the slot turns VALID at the commit or at the
       completion
     - low
     - The slot turns VALID at the commit, before the completion. The set
       cancels a reservation made up to its first cycle, and the slot is empty
       at ``flr_done``. A KEY_LOAD of another function is not stopped and
       ends KEY_REVOKED at its commit, which can come after ``flr_done``. A
       reservation made later in the set is served as usual
     - ``test-dispatch`` case ``rsa_load_sets`` (an RSA KEY_LOAD cancelled by a
       set that holds its target, in the program and in the slot write) and
       ``test-keystore`` case ``key_sets`` (a KEY_LOAD whose target meets the
       FLR part of a set ends KEY_REVOKED, one whose target is only disabled
       runs on). ``test-top`` case ``meet_key_load`` checks the slot state, the
       status and ``flr_done`` in order, and that a new KEY_LOAD of the slot
       rung in the first cycle after ``flr_done`` ends SUCCESS while the
       cancelled load still runs. ``test-keystore`` cases ``flr_reload`` and
       ``flr_reload_cancel`` check that no beat of the cancelled load reaches
       the slot

Landed design
-------------

A later review of the landed design, and the unit proofs and meet tests
run against it, found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C5
     - Every unit had 20 % of the period on each port, so a path
       combinational on both sides of a unit boundary could take 160 % of
       the period in the assembled block while both units met their own
       constraints
     - high
     - Half and half on every connection, 20 % for the driver of the reset,
       the reset bus and the queue configuration, which come from flops
       (``doc/timing.rst``). Port-to-port paths removed from the memory
       master, the entropy buffer, the add/subtract and scalar units
     - ``make pnr-grt-msl_entropy``, the global route of ``make
       pnr-unit-msl_dma``, ``make time-engine``. The key store, the operand
       RAM and the queue manager still have port-to-port paths (known issues)
   * - C6
     - The 16 by 16 digit products of the quotient path and the a·c
       multiplier missed 2.5 ns, and the form that met timing was set aside
       for simulation speed
     - medium
     - The rows, carry-save tree and prefix add form ships in every digit
       product (``msl_mmul_digit``)
     - ``make synth-mmul`` (quotient shell +237 ps, lane shell +279 ps)
   * - C7
     - The elaboration report parsed and sliced the netlist, and the mutant
       script held its own equivalence wrappers
     - low
     - Elaboration on Yosys' own ``hierarchy``, ``proc`` and ``check
       -assert -nolatches`` per unit top. The mutant script is not yet cut
     - ``make elab`` fails on a planted latch, loop, undriven and doubly
       driven net (scratch copies)
   * - K1
     - A PF that times a zeroize command to the end of a slot's sweep keeps
       the slot marked, and the key store acknowledged a reset set only when
       no slot was marked, so no function of the set got ``flr_done``
     - high
     - A set is acknowledged once each slot of the set has been swept
     - ``formal-keystore-ack`` (failed at cycle 30 before the fix),
       ``test-keystore`` case ``keystore_set_commands``
   * - K2
     - A completion write begun before a falling ``func_enable`` went out
       with zero strobes after the set's first cycle and was never written
       again, though its CQ slot was taken, so the ring kept a hole
     - high
     - The memory master zeroes a completion's strobes for an FLR only. The
       specification's table states the outcome
     - ``test-top`` case ``meet_disable_cpl``

