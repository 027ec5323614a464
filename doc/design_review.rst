Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second reading of the
plan against the requirements added cases S1 to S5. Each row below gives the
failing case, its severity, the fix that is now part of the design or the
specification, and the test or run that covers it. A row whose feature is not
built yet says so, and the feature is listed in the README's known issues.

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
     - ``test-engine-x25519`` group x25519_twist (u = 2 and two random twist
       points, each with r = 0, all-ones and random), ``test-ucode-model-x25519``,
       ``test-top`` ct_x25519 (the same three twist points at the ports, each
       with one of r = 0, all-ones and random, and every pairing in
       ``test-top-long``)
   * - R2
     - A subtraction that selects by the sign of a - b + 2N always takes
       a - b + 2N, so 5 - 3 gives 2N + 2 and the next product leaves [0, 2N)
     - high
     - Add returns a + b - 2N when not negative, else a + b. Subtract returns
       a - b when not negative, else a - b + 2N
     - ``test-addsub`` (a = b, a = 0, b = 2N - 1), bound assertion on
       multiplier outputs
   * - R3
     - The RSA window loop rewrites T_p 35 to 70 cycles after a product that
       streams T_p as B issued, so every CRT sign ends FAULT
     - high
     - Read locks held until each unit's last read, writers stall, and an
       assertion checks that no write hits a locked register
     - ``test-seq`` (write-after-read on a multiplier source),
       ``test-engine-rsa`` (every window's scan rewrites the entry register
       that the product of the window before reads)
   * - R4
     - An operand split at a 4 KiB boundary is read as two bursts with
       different IDs, the second returns first, and the most significant word
       first range check sees words out of order
     - high
     - Every read burst of one job's staging uses one ID
     - ``test-dma`` (fields across 4 KiB with reordering across IDs),
       ``test-top`` sign (operands crossing 4 KiB, reordered responses),
       ``test-top`` cross_page (eight jobs of four opcodes from four
       functions staging at once, every input across 4 KiB, responses
       reordered across IDs, one ID per job's input reads)
   * - R5
     - A job checks slot 7 at decode, the PF zeroizes or reloads slot 7 while
       the job waits, and the job signs with zeros or another tenant's key
     - high
     - Per-slot generation recorded at decode and re-checked at copy grant and
       last beat, KEY_REVOKED on mismatch, KEY_LOAD onto a valid slot refused
     - ``test-keystore`` (zeroize against copy), ``test-top`` keyslot
       (zeroize and reload while slot jobs wait). A zeroize during the copy
       itself cannot be aimed at from the ports
   * - R6
     - A KEY_LOAD for slot 7 with mask {3} survives the FLR of VF 3 and later
       makes the slot valid for the next tenant
     - high
     - KEY_LOAD reserves the slot at decode (LOADING, target mask), and a
       zeroize, FLR of a masked function or tamper cancels it with
       KEY_REVOKED
     - ``test-keystore`` (load races), ``test-top`` keyslot (FLR and
       zeroize during KEY_LOAD)
   * - R7
     - Queue 5 is disabled with jobs in flight and rebound, and the old jobs
       write completions into the new ring. On ERROR, younger jobs leave a
       hole or hold job-table entries for ever
     - high
     - Disable stops fetching only, IDLE status, base, size and binding writes
       only while disabled and IDLE, and after a completion-write error the
       remaining jobs retire without completions and are counted
     - ``test-qm``, ``test-top`` disable_rebind and cpl_error
   * - R8
     - With an 8-cycle quotient loop and a RAM round trip between dependent
       products, RSA-2048 CRT sign needs 197,000 to 204,000 cycles
     - high
     - Quotient loop of at most 7 cycles, result forwarding into dependent
       products, verify with e in 2-bit windows
     - ``test-mmul`` figures, and ``test-engine-rsa`` measures the sign at the
       engine ports. A consumer now starts from word 0 formed ahead of the
       resolve pipe and takes the B words of its first iteration from the
       pipe, so two interleaved 1,024-bit chains advance every 129 cycles
       (``mmul-figure-pair-chain-1024``, target 128). The sign program writes
       each chain product to the accumulator it does not read, because a
       product with its own source as destination waited at issue for the
       write-back before it. The sign now takes 196,500 cycles (end of work
       195,905) at the engine ports
   * - R9
     - 256-bit products missed their latency and issue interval with eight
       product slots and an 8-cycle loop
     - medium
     - Loop of at most 7 cycles and forwarding, ten slots for products up to
       576 bits
     - ``test-mmul`` figures
   * - R10
     - Verify accepts (r + n) times Z unconditionally, so a crafted r' with
       x = r' + (p - n) passes
     - medium
     - Take the (r + n) branch only when r < p - n, a public compare
     - ``test-engine-ec`` and ``test-ucode-model-nist``, case r_plus_n_crafted
       of the verify edge files at every curve. ``test-top`` ec_verify
       (r = x(R) + p - n refused and x(R) above n accepted at P-256, every
       curve in ``test-top-long`` curves)
   * - R11
     - An RSA-4096 job at the head of a queue keeps later finished jobs of the
       queue in the job table until no queue can fetch
     - medium
     - Per-queue cap on job-table entries (reset 4), dispatch to the context
       that starts soonest by the engines' public remaining cycles
     - ``test-qm`` (caps), ``test-dispatch`` (assignment), ``test-top``
       long_beside (RSA-4096 public jobs, each followed in its queue by short
       jobs, beside P-256 signs of two other functions). RSA-4096 sign cannot
       be loaded yet, so the long job is the public operation
   * - R12
     - Zeroizing 32 slots at 512 bits per access takes 1,536 cycles
     - medium
     - Four row groups with separate enables zeroized together, 384 cycles
     - ``test-keystore`` (387 cycles for all 32 full slots)
   * - R13
     - A two-operand add on 512-bit slices needs 16 bank reads per cycle
     - medium
     - One-operand operations at 512 bits per cycle, two-operand operations
       read their operands in two cycles per slice unless one comes from the
       multiplier
     - ``test-addsub`` figures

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
     - ``test-dma`` (void and busy IDs), ``test-dispatch`` (early end holds
       the context)
   * - S2
     - ``flr_done`` pulses while a write of the function waits for its
       response, and the write is later translated through the next tenant's
       mapping
     - high
     - The DMA acknowledges a function reset only after every issued write
       burst of the function has its response, so ``flr_done`` waits for it
     - ``test-dma`` (FLR with writes outstanding)
   * - S3
     - A P-521 point coordinate x + p is below 2p and passes the curve check,
       and an inline d = 0 gives an all-zero result with SUCCESS
     - high
     - Staging checks every NIST-curve input coordinate below p and every
       inline private key 0 < d < n
     - ``test-dispatch`` (inline and KEY_LOAD d = 0 and d = n), ``test-top``
       sign (inline d = 0, n, n + 1 and all-ones), ``test-dispatch``
       dispatch_range_edges (P-521 x + p refused, ECDH inline d = 0 refused,
       every bound - 1 and bound), ``test-top`` ecdh ((x + p, y) and
       (x, y + p) at P-521, inline d = 0 at every curve) and ec_verify
       ((Qx + p, Qy) at P-521)
   * - S4
     - RSA primes stay in the multiplier's modulus cache after done, FLR and
       tamper, and blinded exponents stay in the scalar unit
     - high
     - The engine clears the modulus cache, accumulators, forwarding
       registers and scalar registers at every done and abort
     - ``test-mmul`` (cache words after a clear), ``test-seq`` (aborts). No
       test yet reads the accumulators or scalar registers after done
   * - S5
     - A completion ring filled completely has head equal to tail both when
       full and when empty, so the queue hangs or overwrites unread entries
     - high
     - The CQ head doorbell is a ring index, and written-but-unread plus
       reserved completions never exceed size - 1
     - ``test-qm`` full_ring and ``test-top`` rings (4-entry ring filled and
       drained over several passes)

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
     - ``test-mmul`` ``mmul-figure-dependent-start-1024`` (fails)
   * - M2
     - The 256-bit chain is 37 cycles by the plan's own stage counts
     - medium
     - Budget corrected. 36 needs the fused preparation
     - ``test-mmul`` ``mmul-figure-latency-256-chain``
   * - M3
     - A lone 256-bit product cannot reach 36 cycles with a 7-cycle loop
     - medium
     - Known miss with its structural best (about 38 fused), no RTL attempt.
       The drain reads the result RAM from the cycle the last row is
       resolved, so the move to RAM adds no cycle (41)
     - ``test-mmul`` ``mmul-figure-latency-256-alone`` (fails)
   * - M4
     - Two bookings for one cycle overwrite each other and a product hangs
     - high
     - No booking table. A slot is a candidate from the cycle its digit or
       m0 pass starts until it is picked
     - ``test-mmul`` batches and the 256-bit stream
   * - M5
     - A booked slot ahead of a running iteration splits it and breaks the
       resolve carries
     - medium
     - The next beat of the running iteration always goes first
     - ``test-mmul`` all sizes
   * - M6
     - The clear leaves the modulus cache, n', slot words, window, bypass and
       pipeline flops, and nothing is cleared at done
     - high
     - Every such flop is in the one-cycle clear. Every program ends with
       ``MUL_CLEAR``
     - ``test-mmul`` ``mmul-secrets-*`` and ``mmul-abort-*-secrets``
   * - M7
     - Scrub reads take a port and give a job timing from the job before
     - medium
     - The scrub reads and writes only in cycles without a functional access
     - ``test-seq`` sign_constant_cycles
   * - M8
     - A copy and a load or stream-in write one store in the same cycle
     - medium
     - One writer per store per cycle. A copy reads a cycle before it writes
       and waits when the loader's pipe shows a load for the same store in
       the write cycle
     - ``test-mmul`` batches with forwarding and read stalls, assertion
       ``copy_misses_loads``
   * - M9
     - The split quotient stage B is not shown to close
     - medium
     - Built as t0 resolved in stage 1, a·c formed ahead on its own low
       multiplier, products packed to eight terms, prefix adds. The loop
       stays at 7 cycles
     - ``make synth-mmul`` (``msl_mmul_quot_syn``), ``test-mmul``
       ``mmul-figure-quotient-loop-*``
   * - M10
     - The first beat writing an accumulator row meets the next beat's read
       while the valid bit is clear
     - low
     - The bypass wins over the valid mask, and the clear wins over a set
     - ``test-mmul`` ``mmul-acc-bypass``
   * - M11
     - Registered write enables fire in the abort cycle
     - low
     - Port writes and events are gated with abort. An internal row written
       then stays invalid and is scrubbed
     - ``test-mmul`` ``mmul-abort-*``
   * - M12
     - A consumer accepted in the cycle its producer goes free copies
       invalid rows
     - low
     - None needed. The consumer is counted at that edge and the producer
       goes to HOLD
     - ``test-mmul`` batches, ``mmul-abort-hold``
   * - M13
     - Sizes that are not a multiple of four words waste lane beats
     - low
     - Stated limit (P-384 12 beats against 9, P-521 27 against 20.25)
     - None
   * - M14
     - A copy that follows the resolve reads a producer row before it is
       written, or a reallocated slot keeps the row count of its last
       product and a consumer copies stale rows
     - high
     - The copy stalls on a row at or past the producer's count until the
       producer is done. The count is cleared at allocation and changes
       only in a cycle that writes a result row
     - ``test-mmul`` forwarded batches at every size, chains at 256, 1,024
       and 2,048 bits
   * - M15
     - With the result rows in RAM, the drain and a copy read one result
       RAM in the same cycle
     - medium
     - Rows are split by parity over two RAMs. The drain reads first and a
       copy of a row of the same parity waits a cycle
     - ``test-mmul`` forwarded ``MUL_AB`` batches, assertion
       ``copy_misses_drain``
   * - M16
     - With the copy's write a cycle after its read, the consumer's done bit
       is set a cycle late and the copy picks the same consumer again
     - high
     - The pick passes over the consumer whose last row is being written
     - ``test-mmul`` forwarded batches and chains at every size
   * - M17
     - Reads from the result RAMs put the drain's first row and a copy of
       finished rows a cycle later than the flop rows, and the RSA public
       program at 2,048 bits runs past its fixed length
     - high
     - The drain takes a product as its last row is resolved, or as the last
       row of the product before leaves, and a copy reads row 0 in the cycle
       of its pick
     - ``test-engine-rsa``, ``test-mmul``
       ``mmul-figure-latency-256-alone`` (41)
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
       256-bit chain beside an independent product at 16 issue delays and
       fails unless the start meets another candidate at its pick (2 of 16
       did)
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
     - ``test-mmul`` cases ``mmul-abort-start-1024-at-0`` to ``-at-12``
       (every data flop in the cycle after the clear, then the RAMs after
       the scrub)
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
     - Document only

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
     - ``test-regs`` (a request in the first cycle of a 1,000-cycle set is
       done at 2,000), ``test-top`` cases ``flr_stagger`` and ``flr_meet``
       (1,014 worst)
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
     - Derived only. No test runs the memory at the bound with every burst
       outstanding. ``test-dispatch`` case ``flr_set_worst`` measures the
       dispatcher's 138 to 142 cycles after the memory
   * - F3
     - After a set, a job of another function that takes a freed AXI ID can
       receive the data of a voided read of the reset function
     - high
     - The DMA keeps an ID busy until the last beat of its voided reads
       returns, and a client starts no read on a busy ID. The specification
       now says so
     - ``formal-dma`` (no word of a voided ID reaches a client),
       ``test-dma``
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
     - ``test-qm`` case ``qm_cpl_reset_waits`` and the ``msl_qm_chk``
       assertion ``completion_not_while_waiting`` (no completion begun while
       the reset waits). The zero-strobe beat is the DMA's unchanged
       behaviour and was not tested again for this change
   * - F5
     - PF and VF 5 in one set, ``flr_done[5]`` before ``flr_done[0]``: an
       access to VF 5's page between them was both served and refused by
       the text
     - medium
     - The text says an access is served after ``flr_done[f]`` unless an FLR
       of f or of the PF waits or is in service, counted from the address
       handshake, as the register block does
     - ``test-regs``, ``test-top`` case ``reset_alone``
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
       served in a set. A rising enable while the function waits, the late
       completion after a disable set and tamper during a disable set are
       not tested
   * - F7
     - PF FLR and a falling enable of VF 5 in one cycle: the table kept VF
       5's registers and slots, the PF FLR text resets them
     - low
     - The table says the FLR applies when f is the PF, as the register
       block does
     - ``test-regs``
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
     - ``test-dispatch`` case ``rsa_load_sets`` covers the cancel. The
       timing against ``flr_done`` and a reservation during the set are not
       tested
