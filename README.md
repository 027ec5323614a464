# Musala-PKE

Musala-PKE is a public-key offload block for a cloud data-processing unit. Four
Montgomery engines run the public-key half of TLS and IPsec handshakes for 64
host queue pairs, each bound to a PCIe function (a PF and 63 VFs). The block's
point is exact timing: no control decision, memory address or AXI transaction
depends on a key, nonce or operand value.

Two builds come from one source. `msl_pke` is the DPU build. `msl_pke_rot` is
the root-of-trust build for the boot security processor: one engine, no queues
or DMA, operands in a window on the AXI4-Lite port, and key slots loaded from
a fuse port.

The register, descriptor and completion formats of both builds are specified
in `doc/interface.rst`. The multiplier's design is in `doc/multiplier.rst`,
the port budgets of the units in `doc/timing.rst`, and the design review
table in `doc/design_review.rst`.

## Block diagram

```
 AXI4-Lite slave --> msl_regs --queue config--> msl_qm --jobs--> msl_dispatch --stage/start/abort--> msl_engine x NUM_ENGINES
 flr_req           |    function reset bus     |  ^              |  |   ^   ^      <--done/remaining--    seq, mmul,
 func_enable ----->+--> (qm, dma, dispatch,    |  +----end-------+  |   |   |                           addsub, scalar,
 flr_done <--------+     key store; acks back) |                    |   |   |                           opram
                                     desc read | cpl write  operand |   |   +--copy/load-- msl_keystore <-- tamper
                                               v            and     v   |
 AXI4 master (128b, AxUSER = function) <==== msl_dma <=== result ===+   +-- msl_entropy <-- entropy stream
 irq stream <-- msl_qm

 msl_pke_rot:
 AXI4-Lite slave --> msl_rot_regs (descriptor, doorbell, irq) --job--> msl_rot_job_mux --> msl_dispatch --> msl_engine x 1
                     msl_rot_window (4 KiB) <--stage/unload-- msl_rot_stage_rd, msl_rot_unload_wr
 fuse port --> msl_rot_fuse (KEY_LOAD jobs after reset) --job--^            msl_keystore, msl_entropy as above
```

## Layout

| folder | contents |
|---|---|
| `rtl/pkg`, `rtl/if` | shared package, generated curve and microcode packages, unit interfaces |
| `rtl/host` | register block, queue manager, DMA, dispatcher, key store, entropy buffer |
| `rtl/engine` | sequencer, Montgomery multiplier, add/subtract unit, scalar unit, operand RAM |
| `rtl/ucode` | microcode sources of the engine programs |
| `rtl/top`, `rtl/rot` | `msl_pke`, and `msl_pke_rot` with its register front end, window and fuse loader |
| `rtl/lib` | RAM wrappers and FIFO |
| `rtl/chk` | bound checker modules with the concurrent assertions |
| `rtl/msl_pke.f`, `rtl/msl_pke_rot.f` | file lists of each build (`*_chk.f` add the checkers) |
| `dv` | unit benches, top-level testbenches, reference model, DPI-C on OpenSSL, mutant table |
| `formal` | constant-time self-composition of the engine, unit proofs of the queue manager, DMA, key store and dispatcher (SymbiYosys) |
| `syn` | synthesis, timing and placement scripts, one config and SDC |
| `sw/msl_pke_regs.h` | register header for software, both builds |
| `scripts` | microcode assembler, curve constant generator, CI, mutant and report scripts |

## Running

The test command is `make ci`. It runs `lint` (Verilator -Wall and slang on
both builds, waivers with their reasons in `rtl/lint/verilator.vlt`, and a
Verible format check), `elab` (Yosys reads each unit top with read_slang and
runs its own checks on it: `hierarchy -check`, `proc`, `check -assert
-nolatches` for combinational loops, multiply driven and undriven nets and
latches, and a `select -assert-none` on variable bits that the frontend ties
to x because nothing assigns them), the constant-time proof
`formal-ct`, every test target on fixed seeds and the 31 mutant rows as one
scheduled make run, then the coverage report on the files those tests left,
and ends with a line `N passed, N failed`. Single targets
are `make lint`, `make elab`, `make test`, `make mutants` and the test targets
listed below. Verilator builds go through ccache, with the cache inside the
build folder.

`make ci` must stay within 90 CPU-minutes (user plus system) from a clean
clone, and we aim at 30 minutes of wall time on 8 cores. It therefore runs
the long tests at reduced counts:

- The constant-time tests at the ports run P-256 sign (`ctime`) and
  RSA-2048 CRT sign (`ct_rsa_sign`) only, on the one-engine build
  (`test-top-one-engine`), where a lone job takes the same cycles as on
  four engines. `ctime` takes the short edge set (the keys 1 and n - 1, the
  nonces 1 and n - 1) and two random keys, `ct_rsa_sign` two keys. The other
  secret operations are timed at the engine ports in CI and at the ports in
  `test-top-long`.
- The scaling test (`test-top-scaling`) takes 12 P-256 signs on the
  four-engine build and 8 on the one-engine build, with no long jobs beside
  them, and measures completions 3 to 7 on both.
- Three top-level tests run shorter in CI and whole in `test-top-long`:
  `random` stops at 8 signs instead of 16, `cross_page` stages one job from
  each of its four queues instead of two, and `long_beside` puts two
  RSA-4096 jobs in each RSA queue and three signs in each sign queue instead
  of three and four. `x25519` runs 8 jobs and `x25519_all` the rest.
- The engine benches take one random key per program and size. The NIST
  curves run at P-256 and P-384 (P-521 in `test-engine-ec-p521`), and at
  P-384 CI runs one case of each kind (random verify, sign and key
  generation jobs, the off-curve and fault cases, the zero s and key load).
  A fault job of key generation or ECDH takes the program's random job as
  its clean run. The P-256 sign bench runs every edge value and abort
  beside its random key. The RSA bench runs 2,048 bits with every edge
  value and 3,072 bits with the key load, one sign, two public jobs and the
  refused keys. RSA-4096 runs in `test-engine-rsa-4096`. The
  other P-384 and 3,072-bit edge values and four X25519 cases run in `make
  regress`. Every edge class of the EC and RSA benches runs at P-256 or
  2,048 bits in CI.
- `test-ct-pair` compares three pairs of engines, `test-ct-pair-full` six.
- The RSA programs on Python integers run the edge keys at 2,048 bits in CI
  and at every size in `test-ucode-model-rsa-full`. The NIST programs on
  Python integers run P-384 in CI and P-521 in `test-ucode-model-p521`.
- The top-level ECDH test takes the off-curve refusal, which runs the whole
  program, at P-256 only; the long run (`curves`) takes it at every curve.

Each requirement's target is measured in CI by the following targets:

| target of the requirements | CI target (test) |
|---|---|
| one cycle count per program and size at the engine ports | `test-engine-sign`, `test-engine-ec` (P-256 and P-384), `test-engine-x25519`, `test-engine-rsa` |
| zero spread and one AXI request sequence per secret operation at the ports | `test-top-one-engine` (ctime, ct_rsa_sign); the other operations in `test-top-long` |
| P-256 sign within 60,000 cycles, verify within 120,000, one engine | `test-engine-sign`, `test-engine-ec` |
| RSA-2048 CRT sign within 200,000 cycles | `test-engine-rsa` (case `rsa_sign_2048_budget`) |
| four engines at least 3.6 times one engine on P-256 signs | `test-top-scaling` |
| `flr_done` within 2,000 cycles of `flr_req` | `test-top` (flr_all_vfs, flr_stagger, flr_meet, reset_alone, flr and keyslot; every `flr_done` is checked by the testbench's reset model) |

The full sweeps and long runs are in `make regress`, outside CI. It runs
the targets below with `make -k` and ends with the same summary line.

| target | what it runs beyond CI |
|---|---|
| `test-top-long` | constant-time sweeps over 64 random keys and every edge value, including P-384, P-521, RSA-3072 and RSA-4096, FLR and tamper at every stage of a job, scaling with two signs per queue and beside RSA-4096 jobs, sign, verify, ECDH and key generation at P-384 and P-521, RSA signs with short moduli, `fault_x25519` and `fault_rsa`, every X25519 case (`x25519_all`), and `random`, `cross_page` and `long_beside` at their full counts |
| `test-engine-ec-sweep` | 64 random keys per program at P-256, P-384 and P-521 |
| `test-engine-ec-p384` | every edge value and one random key per program at P-384 |
| `test-engine-ec-p521` | the edge values and one random key per program at P-521 |
| `test-engine-sign-sweep` | P-256 sign over 64 random keys beside the edge values |
| `test-engine-x25519-sweep` | every directed case and 64 random keys |
| `test-engine-rsa-edges` | the edge values at 3,072 bits as well as 2,048 |
| `test-engine-rsa-long` | 64 random keys at 2,048, 3,072 and 4,096 bits |
| `test-engine-rsa-4096` | RSA-4096 key load, public jobs, refused keys and one CRT sign |
| `test-ucode-model-rsa-full` | the RSA programs on Python integers with the edge keys at every size |
| `test-ucode-model-p521` | the NIST programs on Python integers at P-521 |
| `test-ct-pair-full` | six pairs of engines compared each cycle |

The four-engine `msl_pke` testbench is built once, in `build/top`, for
`test-top`, `test-top-scaling`, `test-pke-smoke` and `test-top-long`. The
one-engine build (`build/top_one_engine`) is the reference of the scaling
ratio and runs `test-top-one-engine`: the constant-time tests, `fault_ec`
and `key_access`, which run one job at a time and take the same cycles
there at less than half the CPU time. Both are built without module
inlining (`--inline-mult 1`), with their generated functions split at
3,000 statements and their per-cycle code compiled at -O1. Each engine
still has its own copy of the engine code (about 67 MB of the 85 MB of
C++ of the four-engine build). The opcode tests at the top level submit
their independent jobs together on several queues, so the four engines run
them side by side. The sign, NIST-curve, X25519 and RSA benches at the
engine ports are one Verilator build (`msl_engine_tb`), and `+bench=`
picks the one that runs.

In `make ci` the goals that share a build, and every mutant row with the
test of its bench, run in a sub-make of their own group, because make would
otherwise start such a goal only after it had started every other goal. The
groups follow the prerequisites in make's database, and `scripts/ci.sh
--list` prints them with the make command without running anything. The
number of checks at once is capped at one per 4 GB of memory. A mutant
row's bench is stopped at the first verdict that fails on the mutated copy
and not on the tree, and the row's verdict line gives its CPU seconds, the
stopped bench included, and how many of its compiles came from the cache.
Known survivors start first within their group.

Every check writes its wall, user and system seconds beside its log in
`build/logs`, with the peak memory of its largest process in a `.rss` file,
and so do the shared builds (`top-bench`, `top-one-bench`, `engine-bench`,
`dispatch-bench`, `dispatch-one-bench`). Each top-level test has its own
time file in `build/top/logs`.

The elaboration is one Yosys run per unit top: `elab-engine` takes
`msl_engine` flat, and `elab-dpu` and `elab-rot` take `msl_pke` and
`msl_pke_rot` flat with the engines as black boxes (read_slang cannot make
a module with interface ports a black box, so the build tops are read with
their hierarchy and Yosys' `blackbox` command is applied there). Both builds
instantiate the engine with the same parameters, so `elab-engine` covers
the engines of both. Loops through an engine port are not seen by Yosys,
and Verilator finds them in `make lint`. A planted latch, combinational
loop, undriven net and doubly driven net each made `elab-dpu`, and so `make
elab`, fail, shown on scratch copies of the tree with one fault each in
`msl_entropy`.

Other targets outside `make ci`: `formal-ct-ci`, `formal-ct-leak`,
`formal-ct-sim`, `formal-long`, `formal-qm-deep`, `formal-qm-prove`,
`formal-qm-progress`, `formal-keystore-ack`, `formal-keystore-flr-prove`,
`formal-dma-prove`, `formal-dma-read-once`, `formal-dma-write-response`, `formal-keystore-deep`, `formal-keystore-prove`,
`formal-dispatch-deep`, `mutants-equiv`, `test-seq-refmul`, `time-engine`
(each engine module beside the multiplier placed coarsely with its fanout
repaired and timed under the unit SDC), `synth` (the full
`msl_pke`), `synth-host`, `synth-engine`, `synth-mmul`, `synth-dma`,
`pnr-engine`, and the gate-level checks `gls-reset`, `gls-test` and
`gls-cells` on the netlist of `make synth`.

Tools: Verilator 5.052, Yosys with read_slang, slang, Verible, SymbiYosys,
the OpenROAD flow with ASAP7 (for `syn`), OpenSSL libcrypto (`libssl-dev`),
ccache and Python `cryptography`. `.ci/run` installs the last three.

## What works

The DPU build stages, runs and unloads every opcode and size of the
specification on any of `NUM_ENGINES` engines (1 to 4, default 4), with the
private key inline in the input buffer or in a key slot. The root-of-trust build
runs the same jobs with keys loaded from fuses. At the top level, `test-top`
runs P-256 sign, verify, key generation and ECDH, X25519, RSA_PUBLIC, RSA
KEY_LOAD and CRT sign at 2,048 bits (with the 2,047-bit modulus where p < q,
refused keys and the verify-after-sign fault) and the range-check refusals
at every curve against the reference model and OpenSSL; P-384, P-521,
RSA-3072 and RSA-4096 jobs run there in `test-top-long`. Of that target
`curves`, `sign_curves`, `rsa_short`, `fault_rsa`, `fault_x25519`,
`x25519_all`, `random`, `cross_page`, `long_beside`, `flr_stages` and
`tamper_stages` were run on this tree, one at a time or in small sets, and
pass.

- Registers: 64 pages of 4 KiB, queue blocks live in the bound function's
  page, PF-only binding, weights, caps and key-slot commands, the accept and
  ignore rules of the specification, and function resets served in sets:
  every request that arrives while no set is in service joins the next set,
  every unit drops the work of the whole set at once, and each FLR function
  gets its own `flr_done`.
- Queue manager: weighted round-robin over 64 queues with per-queue and
  per-function caps, CQ space reserved at fetch with the size - 1 rule, a
  16-entry job table, completions in ring order with the phase bit,
  DESC_ERROR, completion-write errors with DROPPED, interrupt requests. The
  status a completion carries when `tamper` rises is decided at the AXI
  ports (AW before or after the rise), as the specification states.
- DMA: AXI4 master with 16 reads and 8 writes outstanding, bursts split at
  4 KiB, one ID per job, big-endian fields of 1 to 512 bytes at any byte
  address, error reporting per word, void and busy IDs for early ends, and
  function reset with zero-strobe beats and a B response for every accepted
  write. A completion write already begun keeps its data through a falling
  enable and is zeroed by an FLR only. Client requests are taken from
  registered copies, so no ready output depends on a request input. The
  queue manager's tamper rule needs `data_ready` of a completion write to
  rise no earlier than the first cycle in which that write's AW is valid at
  the port. `msl_dma_chk` checks this order
  (`completion_data_ready_after_aw`) from the client and AXI ports, in
  `test-dma` and in both top-level builds.
- Dispatcher: decode of every opcode with the specified check order, a pair
  supported exactly when the microcode ROM holds its program, staging of
  every opcode's fields into the EC and RSA context maps, X25519 byte order
  with the u mask and the scalar clamp, the RSA key copy from a slot into the
  context, RSA KEY_LOAD through a context with the slot written from the
  context after the load program and the reservation cancelled on every
  other end, range checks while staging (inline d, verify r and s, point
  coordinates below p, RSA m < N, RSA_PUBLIC N odd with a nonzero top word
  and e odd and above 1), entropy
  staging, double buffering, unload of one or two fields of any size, early
  ends, function resets of a whole set of functions at once, and tamper.
  Each engine is scored by when a new job
  could start on it, counting the programs already waiting for it.
- Key store: 32 slots of 384 words, zeroization of all slots in under 512
  cycles, of the slots of every FLR function of a reset set in one sweep,
  generation counts, reservations for KEY_LOAD. Each load beat carries the
  generation its reservation gave, so the beats of a load cancelled by a
  zeroization are refused and the slot can be reserved again at once.
- Engine: word-serial CIOS Montgomery multiplier for moduli up to 4,096 bits
  with 14 product slots, eight lanes and result forwarding that follows the
  producer's resolve row by row, split into slot control, operand store,
  beat issue, copy and preparation modules. Its accumulator and B operand
  rows are RAM (`msl_ram_1r1w`, tiled from `fakeregfile_128x64` on ASAP7)
  behind a registered slot pick, with valid bits per row, a same-edge bypass
  and a scrub after every clear. The 512-bit add/subtract unit forwards its
  own results into dependent commands. The add/subtract and scalar units
  wipe every register that holds operands, digits, sums or results on the
  clear at the end of a job and on an abort, and their checkers assert it.
  The scalar unit blinds ECC scalars, X25519 scalars and CRT exponents,
  recodes them into Booth digits, nibbles, 2-bit digits or single bits, and
  computes the 64-bit n' and low products of the RSA key load. The operand RAM has two contexts, and the microcoded
  sequencer its scoreboard and status instructions (invalid input, rejected
  signature, branch on a public compare).
- Programs, each with one fixed length per opcode and size: ECDSA sign,
  verify, key generation and ECDH on P-256, P-384 and P-521, KEY_LOAD of EC
  and X25519 keys, X25519 with the blinded 573-bit ladder and the ladder
  relation check, RSA_PUBLIC computing its own n', RSA_CRT_SIGN with exponent
  blinding, full table scans and the verify-after-sign fault check, and the
  RSA KEY_LOAD program with its key checks, at 2,048, 3,072 and 4,096 bits.
- Root-of-trust build: register front end with one descriptor and one
  completion block, doorbell, busy and done status, `irq` with enable and
  write-one-to-clear status, a 4 KiB operand window that refuses writes while
  a job uses it, and a fuse loader that runs a KEY_LOAD for each fuse image
  before the block reports READY. A fuse request is held with its address
  until `fuse_req_ready`, and only words that hold header or key bytes are
  read.

## Tests

| target | what it runs |
|---|---|
| `test-top` | class-based testbench of `msl_pke` with the reference model and scoreboard: registers, decode statuses, rings and phase, DESC_ERROR, completion-write errors, disable and rebind, FLR, reset in mid-traffic, backpressure, key slots, P-256 sign, random traffic, and one test per feature of the other opcodes (RSA public and CRT sign through KEY_LOAD, ECDSA verify with its corner cases, ECDH, key generation, X25519, range-check refusals at every curve). Reset sets: all 63 VFs reset in one cycle with jobs in every stage, staggered and repeated FLRs, an FLR beside a falling enable, a PF FLR behind a VF set, FLR and tamper in one cycle, each kind of reset alone followed by an access in its first cycle. The meets of a disable with a rising enable, with a completion already begun, with tamper, and of KEY_LOADs with FLRs and disables (`meet_*`). Fault checks: a bit flipped in the operand RAM before the on-curve check ends FAULT with no result bytes (`fault_ec` in `test-top-one-engine`; `fault_x25519` and `fault_rsa` in `test-top-long`). Every W beat is searched for 8 bytes of any secret the testbench has seen, and undefined opcodes and sizes end INVALID_OPCODE or INVALID_SIZE. In every cycle of `rst_n` low of every test a monitor checks that no ready or valid output is high and no handshake is made. `result_error` answers result write bursts with SLVERR while a later field is still being sent, and a field split at 4 KiB, on four engines as well |
| `test-top-one-engine` | the same testbench on the one-engine build: constant time of P-256 sign and RSA-2048 CRT sign (`ctime`, `ct_rsa_sign`), `fault_ec` and `key_access`, and the rules at the ports: result-write errors (`result_error`), RSA_PUBLIC refusals of even and short moduli with their cycles and AXI sequence (`rsa_public_modulus`), a tamper rise swept one cycle at a time over a decode-ended job and over the start of a P-256 sign (`tamper_sweep`), each valid or ready output left waiting as `rst_n` falls (`reset_valid_held`), CONFIG refusals on a disabled IDLE queue (`cfg_ignored_idle`), reset sets of four VFs beside another VF's RSA_PUBLIC (`flr_sets_behind`), a completion kept over a disable and then met by an FLR that waits behind another set (`meet_cpl_kept_flr`), tamper over the dispatcher's decoder (`tamper_decode`: a three-cycle pulse while a KEY_LOAD waits to reserve a slot that a ZEROIZE_ALL is still clearing, after which the slot reads empty and a sign from it ends KEY_ACCESS, and a rise swept one cycle at a time from the fetch of an inline-key sign to past its first operand read, each ending TAMPER with no result write after the rise), and the remaining meets of the specification's table: an FLR with a begun completion write swept from 4 cycles before its AW to 9 after, with tamper in the FLR's cycle every other round (`meet_flr_cpl`), an FLR over the fetch, decode and staging of a sign one cycle at a time (`meet_flr_fetch_decode`), a slot zeroize over decode and the key copy of a sign on the slot (`meet_zeroize_slot_job`, every third cycle), an FLR of a target function over a KEY_LOAD's reservation and commit (`meet_flr_key_load`), a doorbell against a fetch decision (`meet_doorbell_fetch`), tamper against a descriptor read error (`meet_tamper_desc_error`), base, size and binding writes to an enabled queue and to a disabled queue with jobs in flight (`meet_cfg_busy`), a PF FLR and a falling enable in one cycle (`meet_pf_flr_disable`), doorbells written before READY (`reset_doorbell_early`), and the STATUS read just after a failed completion write (`cpl_error_status`) |
| `test-top-scaling` | the testbench's scaling test on the `test-top` build and on a one-engine build: 16 P-256 signs from 16 queues on 4 functions, every signature checked, and the ratio of the two sign rates against 3.6 |
| `test-top-long` (`make regress`) | the same testbench: four-engine scaling against a one-engine build, mixed traffic with RSA_PUBLIC jobs and with RSA-2048 and RSA-4096 CRT signs, the longest reset set with every burst at the memory bound, FLR and tamper at every stage of a job, the slot zeroize over a sign swept one cycle at a time (`meet_zeroize_slot_job`), sign, verify, ECDH and key generation at P-384 and P-521, RSA-3072 and RSA-4096, and the constant-time sweeps over 64 random keys and every edge value |
| `test-pke-smoke` | the testbench's smoke test (one job of each kind, READY after reset) on the `test-top` build |
| `test-rot` | `msl_pke_rot` with a model: fuse loading with read errors and bad keys, sign with inline and fuse keys, window and doorbell writes during a job, irq, tamper in mid-job and mid-load, first access after reset, result fields that cross the window end, fuse requests held across read errors and tamper, a P-521 image after a failing word, and outputs left waiting as `rst_n` falls. The requests that meet are swept a cycle at a time: window, `DESC`, doorbell and `IRQ_STATUS` writes across the end of a job, window writes and reads across its staging and its result writes, doorbells across the rise of READY, tamper across the staging of a job (`tamper_rise_in_decode`, `tamper_over_decode`, each ending TAMPER with the result field untouched) and across a fuse load. Every register is read after a reset that cuts a running job. Monitors check every port in every cycle of `rst_n` low and every fuse request and register response until its handshake |
| `test-rot-p521` (`make regress`) | the root-of-trust bench with a P-521 key generation at `OUT_ADDR` 0, whose first result word holds only pad bytes below the window, checked against OpenSSL |
| `test-engine-sign`, `test-engine-sign-sweep` (`make regress`) | one engine through its staging port, P-256 sign against OpenSSL over one random key (64 in the sweep), the edge values and aborts |
| `test-ct-pair`, `test-ct-pair-full` (`make regress`) | two engines signing P-256 side by side on different keys and entropy, every control and handshake signal compared each cycle by a concurrent assertion, over 3 pairs (6 in the full run) |
| `test-engine-ec`, `test-engine-ec-p521` and `test-engine-ec-sweep` (`make regress`) | ECDSA verify, key generation, ECDH, KEY_LOAD and the P-384 and P-521 signs at the engine ports against OpenSSL: edge scalars, verify corner cases (the point at infinity, Q = -G, the crafted (r + n) signature), one or 64 random keys per program, and the on-curve fault check (a bit of the point flipped in the operand RAM ends FAULT at the program's fixed length) for P-256 sign, ECDH and key generation and P-384 key generation. The X25519 and RSA benches fault the ladder relation and the verify-after-sign the same way |
| `test-engine-x25519`, `test-engine-x25519-sweep` (`make regress`) | X25519 at the engine ports against OpenSSL: RFC 7748 vectors, u of p and above, low-order and twist points with blinding words of zero and all-ones, clamp edges, and 64 random keys |
| `test-engine-rsa`, `test-engine-rsa-4096` and `test-engine-rsa-long` (`make regress`) | RSA key load, public and CRT sign at the engine ports against OpenSSL `BN_mod_exp`: one key per size and the edge values with refused keys at 2,048 and 3,072 bits, the RSA-4096 jobs and one RSA-4096 sign in `test-engine-rsa-4096`, and 64 keys per size |
| `test-seq`, `test-ucode-model`, `test-ucode-model-nist`, `test-ucode-model-rsa`, `test-ucode-model-x25519`, `test-ucode-model-p521` and `test-ucode-model-rsa-full` (`make regress`) | sequencer hazards on the real units (among them a scalar word result written over the C operand of an AB + C still in flight, and compares issued while another compare's flag is pending, each followed by a jump on its last flag), the refusal statuses in priority order with the guarded copy, aborts in mid-job, in the unit clears after the end and in the padding, both contexts ready in one cycle, and the fault check; every program's microcode on Python integers |
| `test-mmul`, `test-mmul-w16` | the multiplier against OpenSSL BN at 256 to 4,096 bits, and at 16-bit words with two lanes: chains, two interleaved 1,024-bit chains, bypass, aborts in every slot state, storage cleared after done and abort, and the bound cases (moduli with the top word all ones or only the top bit set, every pair of 0, 1 and 2N - 1, dependent squarings from 2N - 1, with at least one streamed start taking a guard word of one), each result below 2N, an abort in each cycle from L to L+12 of a dependent start with every data register read after the clear, a dependent start beside an independent product, and the chain figures of the multiplier note |
| `test-mmul-bound` | the multiplier with four small slots of four words and no large slot at 16-bit words, the configuration whose row-range wrap broke results below 2N |
| `test-addsub`, `test-addsub-w16`, `test-scalar`, `test-scalar-w16`, `test-opram` | the datapath units against Python integers, no residue of a job in the add/subtract and scalar units after the clear at its end and after an abort placed where an FLR or a tamper meets it, a clear and a blind behind a digit held at the port, and word operations whose load and store meet a higher RAM port that holds every bank |
| `test-regs`, `test-qm`, `test-dma`, `test-entropy` | the host units with models of their neighbours, among them completion writes answered with DECERR and SLVERR (`cpl_errors`), and a completion abandoned by an FLR at each step of the writer while another function's response returns (`qm_cpl_abandon_meets_response`) |
| `test-dispatch`, `test-dispatch-one-engine`, `test-keystore` | the dispatcher and key store with models of the queue manager, DMA, entropy source and engines, on four engines and on one, including tamper, function resets, zeroize commands and held readies placed in single cycles of the decoder, stager, contexts and unloader, an end held in the end register across each kind of reset (`reset_meets_end`), a tamper rise in the decoder's decide cycle, in its wait for queue room and in a KEY_LOAD's wait for its reservation (`dispatch_tamper_before_push`, `dispatch_tamper_in_reserve`), and key store copies held by a commit and a sweep. The four-engine build leaves EC_KEYGEN at P-384 out of its program table to check NOT_SUPPORTED, and the one-engine build lists it |
| `test-ossl-dpi` | the OpenSSL DPI-C library against known answers |
| `formal` | bounded proofs of the queue manager, the DMA, the key store and the dispatcher on reduced packages (`formal-qm`, `formal-dma`, `formal-keystore`, `formal-dispatch`), each with a cover run that shows what its bound reaches; `formal-long` (outside CI) runs the queue manager to 28 cycles, abc pdr on the queue manager harness, k-induction of the queue manager under bounded waits and k-induction on each path of the DMA harness |

Signatures produced by `test-top`, `test-rot`, `test-engine-sign` and
`test-engine-rsa` are verified again by Python `cryptography` inside the
target. Every clocked bench ends a hang with a failing verdict from its own
cycle watchdog. Every Verilator bench of the RTL starts from random initial state
(`+verilator+rand+reset+2`) with a fixed `+verilator+seed` per target.

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the
tree and runs the row's unit bench. The rows are deliberate test bugs,
one-line faults drawn with `shuf`, half in control logic. The table holds 31
rows. The first draw had 30. Row 16 did not build and is back as row 33
with its original fault on the same statement, where it still does not
build. Row 5 went with its line in the staging rewrite and row 32 was drawn
in its place. Rows 2 and 30 went with their lines when the add/subtract
front end was rewritten, and rows 34 and 35 were drawn in their place. Row 5 was killed in every recorded run and is not back. Row
12 keeps its fault (the test turned from == to !=) on the line that now
does the job of its old one, and rows 3, 7, 17 and 32 follow their
statements where edits moved them. The table's header gives this history.

Rows 7 and 22 are proved equivalent to the tree by the tool and run their
proofs instead of their benches in CI (`make mutants-equiv-proved`, settings
in `dv/mutants/equiv/rows.tsv`). Row 22 is proved by one SAT call with the
registers of the two copies matched by name. Row 7 is proved at the ports of
`msl_mmul_slots` with a relation on its slot record (`m7_view.sv`), the
readers of the mutated bit outside the slot unit are found by gate-level
fanout (only `msl_mmul_issue`), and a second proof shows that the issue unit
ignores the bit wherever the relation lets the copies differ. Row 23 is
killed by `test-addsub`, and its proof also holds. Rows 21 and 31 are the
two waived rows, each with its reason in `dv/known_failures.txt`, and row 33
does not build, which is neither a kill nor a pass. The CI summary prints
the counts of killed, proved, waived, surviving and unbuilt rows.

## Coverage

Line and branch coverage is taken from the unit benches and the
root-of-trust bench, which build with `--coverage-line --coverage-user`.
The top-level builds (`build/top`, `build/top_one_engine`) build with
`--coverage-user` only, so they count cover points but no lines. Every run
of an instrumented binary writes its own file to `build/cov`. In CI the
report runs after the tests, on the files that they left, so no test is
built or run a second time. Alone, `make coverage` runs the tests first.

`make coverage` runs the tests below and then `make coverage-report`. The
report merges the files with `verilator_coverage --write`, writes annotated
sources to `build/cov/annotate`, and gives one verdict per unit, per
shipped build and per cover point. It fails when a unit or a build is under
90 % of its line or branch points, when a cover point or covergroup bin was
never reached, and when a run that it expects left no file. The table of
units and modules is written to `build/cov/units.md` and the points never
reached to `build/cov/missed.txt`.

| source of coverage | tests |
|---|---|
| lines, branches and cover points | `test-regs`, `test-qm`, `test-dma` (one file per case), `test-entropy`, `test-dispatch`, `test-dispatch-one-engine`, `test-keystore`, `test-addsub`, `test-addsub-w16`, `test-opram`, `test-scalar`, `test-scalar-w16`, `test-mmul`, `test-mmul-w16`, `test-mmul-bound`, `test-seq`, `test-rot` |
| cover points only | `test-top`, `test-top-one-engine`, `test-top-scaling`, `test-pke-smoke` |

`COVERAGE=0` builds every bench without coverage. The bench binaries
that make keeps as files are not rebuilt when only that setting changes,
and a binary built with coverage writes `coverage.dat` to the working
folder when it runs without the file argument, so a build and its runs
must take the same setting.

Verilator counts a line point for each block of statements and each
`case` item, and a branch point for each arm of an `if` and of a `?:`. A statement that runs in
several benches, instances or parameter sets is one point, reached if any
run reached it.

### Measured coverage

Measured by `make coverage-report` after `make ci` in a worktree of this
tree (not a clean clone), with `test-rot` and `formal` run again after the
last bench change, over the files of the tests above. Line and branch
points are from the unit and root-of-trust benches only.

| unit | line points | branch points | return arms set aside |
|---|---|---|---|
| `rtl/host` | 98.1 % (564 of 575) | 99.4 % (826 of 831) | 28 |
| `rtl/engine` | 98.7 % (448 of 454) | 99.4 % (871 of 876) | 14 |
| `rtl/rot` | 94.3 % (83 of 88) | 96.3 % (181 of 188) | 0 |
| `rtl/lib` | 100.0 % (9 of 9) | 100.0 % (18 of 18) | 0 |
| `rtl/top` | no points | no points | 0 |
| `msl_pke` build, every file of its list | 98.4 % (1,021 of 1,038) | 99.4 % (1,715 of 1,725) | 42 |
| `msl_pke_rot` build, every file of its list | 97.8 % (813 of 831) | 98.9 % (1,470 of 1,486) | 33 |

`rtl/top` is not held to the threshold: `msl_pke` holds instances and one
continuous assignment, and Verilator counts no point in it. Modules under
90 % on their own are `msl_mmul_csa` (two functions that only size a
parameter), the type classes `msl_mmul_beat` and `msl_mmul_slot`, and
`msl_dma_split`, whose one missed arm is tied off in both instances.

### Points not reached

Every point of the host and engine units that the tests leave unreached
was examined against the RTL, and none of those below can be reached by a
legal stimulus at the unit's ports. Default arms of state machines whose
every encoding is named, or whose reset and arms only load named states,
are left out of the table: `msl_dispatch_stage` (14 states),
`msl_dispatch_decode` (6), `msl_dispatch_ctx` (12), `msl_dispatch_unload`
(9), `msl_keystore` (`fn_state`, 4 in two bits), `msl_qm_cpl` (8 in three
bits), `msl_qm_fetch` (5), `msl_regs_qblock` (the register index, 8 in
three bits) and `msl_seq` (the job state, 5).

| point | why no test reaches it |
|---|---|
| `msl_dispatch.sv`, engine score saturation | The score is at most the running program's remaining cycles plus one waiting job, twice the longest program (2 × 1,577,500 cycles), which stays below 2^22 - 1. |
| `msl_dispatch_decode.sv`, reservation refused with tamper low | The decoder is the only reserver, and a slot that the checks found neither VALID nor LOADING cannot become either before the reservation, so a refusal comes with tamper high. |
| `msl_dispatch_unload.sv`, read pipeline busy at the finish | A job reaches the finish step either with no row read or at least three cycles after the read of its last row, so the two-stage read pipeline is empty there. |
| `msl_dispatch_pkg.sv`, `supported_pairs()` | Only sets the constant `SUPPORTED_PAIRS`, so it runs at elaboration. |
| `msl_dma_split.sv`, drop while busy | Both instances (`msl_dma_rd`, `msl_dma_wr`) tie `drop` to 0. |
| `msl_seq.sv`, start in the done cycle | The dispatcher lowers `ctx_ready` the cycle after a start and raises it only after the context is unloaded, zeroized and staged again, so no context is ready in its own done cycle. |
| `msl_mmul_issue.sv`, window row wrap | The window base moves one word per iteration, a product has as many iterations as words, and every ring holds at least two words more than its slot's largest product. |
| `msl_mmul_drain.sv`, row in flight while the spare moves out | A full spare comes with a full output register, and a row is read only when fewer than two are held. |
| `msl_mmul_csa.sv`, five points | `reduce_once` and `level_count` only size `LEVELS` at elaboration. |
| `msl_mmul_pkg.sv`, two class lines | `msl_mmul_beat` and `msl_mmul_slot` are virtual classes whose types alone are used. |

The root-of-trust units were examined the same way. `msl_rot_unload_wr`'s
pad-only first word is reached only by a P-521 key generation at window
offset 0 (`test-rot-p521`, outside CI). The other points there are not
reachable: the window always grants the unloader first and answers one
cycle after a grant, the dispatcher ties the write `rsp_ready` high and the
stager's raw flag low, a window write is taken only while BUSY is clear, a
fuse load ends only after the stager has drained its reads, and the rest
are default arms of fully decoded state machines.

### Exclusions

The exclusions are in `dv/cov/exclusions.vlt`, each with its reason:

- The testbenches, models and Verilator's own `verilated_std.sv` are not
  counted, because they are not the design.
- The line points of the checker modules in `rtl/chk` are not counted.
  Their cover properties and covergroups are.
- Verilator 5.052 never counts an `if`, `else` or `case` arm whose
  statements hold a `return`, so such a point reads zero however often it
  runs (a function such as the address decode of `msl_regs` shows it). The
  report sets these arms aside and prints their number per unit. If one of
  them is ever counted, the unit's verdict fails, because the rule would
  then be wrong.

No design line is excluded. Unreached default arms of fully decoded
`case` statements are still counted as missed.

### Cover points

The cover points are cover properties and covergroups in the bound
checkers, so every build that takes `--coverage-user` counts them.

| plan item | where | points | reached |
|---|---|---|---|
| every opcode with every size, every status | covergroup `job_end_cg` in `msl_dispatch_chk`, sampled at each job end: 8 opcodes, 7 sizes, their 56 pairs, 15 statuses, and the 26 pairs with a program ending SUCCESS | 112 bins | 112 |
| queue states and the phase wrap | `msl_qm_chk`: CQ phase wrap to 0 and back to 1, a completion written with phase 0, a queue with work held by its own cap, by its function's cap and by CQ space, stopped by a descriptor error and by a completion-write error, dropped by a reset, ring restarted, idle, descriptor read error | 12 | 12 |
| each DMA error on each channel | `msl_dma_chk`: SLVERR and DECERR on descriptor reads, operand reads, completion writes and result writes, and the error flag delivered to each of the four clients | 12 | 12 |
| every kind of reset meeting every job stage | `msl_dispatch_chk`: FLR, falling enable, PF FLR, tamper rise and block reset, each in the first cycle of the reset, against a job of a hit function in decode, the dispatcher queue, staging, a staged context, a running context and the end register | 30 | 30 |
| the multiplier's accumulator bypass | `msl_mmul_chk` (`accumulator_bypass_taken`, and four more on the streamed start, the copy and the scrub) | 5 | 5 |
| scoreboard stalls of each unit | `msl_seq_chk`: read-after-write, write-after-read and write-after-write stalls of the multiplier, add/subtract and scalar commands, and stalls on a busy tag and a pending flag | 11 | 11 |

Every cover point is reached. `tamper_meets_end` is reached only by the
one-engine top-level build, where the tamper sweep meets the single cycle
in which an end waits in the end register.

## Measured figures

| figure | target | measured | make target |
|---|---|---|---|
| P-256 ECDSA sign, dispatch to done, one engine | at most 60,000 cycles, zero spread | 50,000 cycles, spread 0 over 17 jobs (one random key, the edge values and the aborts) | `test-engine-sign` |
| P-256 ECDSA sign over 64 random keys and the edge values | at most 60,000 cycles, zero spread | 50,000 cycles, spread 0 over 77 jobs, 76 signatures checked by Python | `test-engine-sign-sweep` |
| P-256 signatures checked by Python `cryptography` | every signature | 13 of 13 | `test-engine-sign` |
| P-256 sign program, end of work before padding | none | 40,466 cycles | `test-seq` |
| P-256 ECDSA verify, start to done, one engine | at most 120,000 cycles | 78,000 cycles, spread 0 over 16 jobs (end of work 72,242) | `test-engine-ec` |
| P-256 key generation and ECDH, start to done | zero spread | 44,000 and 86,000 cycles, spread 0 over 10 and 14 jobs | `test-engine-ec` |
| P-384 sign, verify, key generation and ECDH, start to done | zero spread | 260,000, 200,000, 190,000 and 190,000 cycles, spread 0 over 2, 3, 2 and 2 jobs | `test-engine-ec` |
| P-384 sign, verify, key generation and ECDH with every edge value and one random key, start to done | zero spread | 260,000, 200,000, 190,000 and 190,000 cycles, spread 0 over 10, 16, 10 and 13 jobs | `test-engine-ec-p384` |
| P-521 sign, verify, key generation and ECDH with the edge values and one random key, start to done | zero spread | 600,000, 900,000, 530,000 and 530,000 cycles, spread 0 over 10, 16, 9 and 13 jobs | `test-engine-ec-p521` |
| P-256 verify, key generation and ECDH over 64 random keys and the edge values | zero spread | 78,000, 44,000 and 86,000 cycles, spread 0 over 142, 73 and 77 jobs | `test-engine-ec-sweep ENGINE_EC_SWEEP_SIZES=p256` |
| P-384 sign, verify, key generation and ECDH over 64 random keys and the edge values | zero spread | 260,000, 200,000, 190,000 and 190,000 cycles, spread 0 over 73, 142, 73 and 76 jobs | `test-engine-ec-sweep ENGINE_EC_SWEEP_SIZES=p384` |
| X25519, start to done, one engine | zero spread | 115,000 cycles, spread 0 over 13 jobs (end of work 111,638) | `test-engine-x25519` |
| X25519 over 64 random keys and the edge values | zero spread | 115,000 cycles, spread 0 over 104 jobs (end of work 111,638 in each) | `test-engine-x25519-sweep` |
| P-256 sign at the ports, first operand read to first result write | at most 60,000 cycles, zero spread | 50,035 cycles (50,251 doorbell to completion), spread 0 over 6 jobs (the keys 1 and n - 1, the nonces 1 and n - 1, 2 random keys) | `test-top-one-engine` (ctime) |
| AXI request sequence of a P-256 sign over keys | identical | identical | `test-top-one-engine` (ctime) |
| Control and handshakes of two engines signing different keys | equal every cycle | equal over 3 pairs (the short set) in `test-ct-pair`; equal over 6 pairs of 50,000 cycles (random keys, d = 1, n - 1, n - 2, all-ones and all-zero entropy) in `test-ct-pair-full` | `test-ct-pair`, `test-ct-pair-full` |
| P-256 sign, root-of-trust build, dispatch to done | same as the DPU build | 50,000 cycles, spread 0 over 9 runs | `test-rot` |
| Four engines over one, P-256 signs from 16 queues on 4 functions | at least 3.6 | 4.000: 80.00 and 20.00 signs per million cycles over completions 3 to 7 (12 signs on four engines, 8 on one), engines busy 1.000 and 0.999 of the window, every signature checked | `test-top-scaling` |
| Jobs per million cycles with model engines of 6,600 cycles, 4 and 1 engines | none | 603 and 151 (ratio 3.99) | `test-dispatch`, `test-dispatch-one-engine` |
| `flr_done` after `flr_req`, all 63 VFs reset in one cycle with jobs in staging, run, unload, completion write and descriptor read, memory slow behind every unit, PF jobs completing | within 2,000 cycles | 708 cycles, longest set 707 | `test-top` (flr_all_vfs) |
| `flr_done` after `flr_req`, FLRs staggered by 1, 10 and 100 cycles, a repeated FLR, FLR beside a falling enable, a PF FLR behind a VF set, FLR and tamper in one cycle | within 2,000 cycles | 555 worst when staggered, 1,013 for the PF FLR behind a VF set (longest set 832) | `test-top` (flr_stagger, flr_meet) |
| `flr_done` after `flr_req`, each kind of reset alone in mid-traffic, then a register access or a doorbell in the first cycle after it | within 2,000 cycles | FLR 716 to 718, PF FLR 712 to 713 | `test-top` (reset_alone) |
| Completion write met by an FLR sampled 4 cycles before to 9 after the completion's AW, with and without tamper | data when the W beat is first valid by the set's first cycle, WSTRB 0 after | 8 with data, 16 with WSTRB 0, 4 withdrawn over 28 rounds, the boundary at the set's first cycle | `test-top-one-engine` (meet_flr_cpl) |
| Slot zeroize answered 6 to 99 cycles after the doorbell of a sign on the slot | KEY_ACCESS, then KEY_REVOKED, then the job runs on | every third cycle: KEY_ACCESS to 24, KEY_REVOKED 27 to 90, SUCCESS with a verified signature at 93; every cycle: KEY_ACCESS to 26, KEY_REVOKED 27 to 92 | `test-top-one-engine` (meet_zeroize_slot_job); `test-top-long` for every cycle |
| FLR of a target function sampled 1 to 53 cycles after a KEY_LOAD's doorbell | served, then cancelled with the slot empty at `flr_done`, then committed and cleared | 27 served, 23 cancelled, 3 committed | `test-top-one-engine` (meet_flr_key_load) |
| `flr_done` after `flr_req`, FLR and tamper at every stage of a job | within 2,000 cycles | 801 cycles worst over 19 stages (two functions at once, slow memory behind every unit), 224 CPU-seconds; `tamper_stages` passes (75 CPU-seconds) | `test-top-long` (flr_stages, tamper_stages) |
| Dispatcher acknowledgement of a reset set: functions 3 and 5 with jobs running and staged on two engines and queued; a PF FLR with every engine running, the other contexts staged or staging, one unload and two queued jobs, voided reads and write data held 600 cycles by the memory | at most 1,000 cycles | 134; 741 | `test-dispatch` |
| Dispatcher acknowledgement of one function, worst over running, staged and queued jobs; unloading with write data held 1,000 cycles | at most 1,000 cycles | 389; 1,142 | `test-dispatch` |
| RSA-2048 CRT sign, start to done, one engine | at most 200,000 cycles, zero spread | 196,500 cycles, spread 0 over 8 jobs | `test-engine-rsa` |
| RSA-2048 CRT sign at the ports, key from a slot loaded by RSA KEY_LOAD | zero spread, identical AXI request sequences | 196,554 cycles first operand read to first result write, 196,828 doorbell to completion, spread 0 over 2 jobs, one AXI request sequence | `test-top-one-engine` (ct_rsa_sign) |
| RSA-3072 CRT sign, start to done | zero spread | 816,500 cycles (one job in CI) | `test-engine-rsa` |
| RSA KEY_LOAD, public and CRT sign over 64 random keys at 2,048, 3,072 and 4,096 bits | zero spread | 9,200 / 18,800 / 196,500, 15,000 / 38,800 / 816,500 and 24,500 / 67,600 / 1,577,500 cycles, spread 0 over 64 jobs each (65 signs at 2,048 bits with the faulted sign), 597 verdicts passed, 192 signatures checked by Python; about 177 million cycles in 6,689 s of wall time and 6,647 CPU-seconds, seed 1 | `test-engine-rsa-long` |
| RSA-4096 CRT sign, start to done | zero spread | 1,577,500 cycles (one job) | `test-engine-rsa-4096` |
| RSA CRT sign, public and KEY_LOAD with every edge value in a job of its own at 2,048 and 3,072 bits | zero spread | signs 196,500 and 816,500 cycles over 11 and 10 jobs (the faulted sign included), public 18,800 and 38,800 over 5 jobs each, KEY_LOAD 9,200 and 15,000 over 7 jobs each (5 refused keys per size), spread 0, 10 signatures checked by Python | `test-engine-rsa-edges` |
| RSA public at 2,048, 3,072 and 4,096 bits, start to done | zero spread | 18,800 and 38,800 cycles, spread 0 over 5 and 2 jobs; 67,600 over 3 jobs | `test-engine-rsa`; `test-engine-rsa-4096` for 4,096 bits |
| RSA KEY_LOAD at 2,048, 3,072 and 4,096 bits, start to done | zero spread | 9,200 and 15,000 cycles, spread 0, five refused keys per size; 24,500 at 4,096 bits | `test-engine-rsa`; `test-engine-rsa-4096` for 4,096 bits |
| Multiplier issue interval, independent 256-bit products | 4 cycles | 4.00 | `test-mmul` |
| Multiplier issue interval, independent 1,024-bit products | 64 cycles | 64.00 | `test-mmul` |
| Multiplier quotient loop | at most 7 cycles | 7 | `test-mmul` |
| 256-bit product, issue to dependent issue | at most 36 cycles | 30 | `test-mmul` |
| Lone 256-bit product, accept to write-back | at most 36 cycles | 41 | `test-mmul` |
| Dependent 1,024-bit product, start after producer's last iteration | at most 6 cycles | 6 | `test-mmul` |
| Two interleaved dependent 1,024-bit chains, cycles per product of each | at most 128 | 129 | `test-mmul` |
| Lone 2,048-bit chain, cycles per product | none (the multiplier note states 260) | 260 | `test-mmul` |
| Two interleaved P-384 and two 256-bit chains, cycles per product; start distance after a start that lost the preparation multiplier | none (the note states 44 and 30; D of 16 and 15) | 44 and 30; D 16 and 15, once per pair of chains | `test-mmul` |
| Idle lane cycles between back-to-back 1,024-bit products | at most 1 | 0 | `test-mmul` |
| Add/subtract, producer issue to the dependent's first read, 256 and 512 bits | at most 6 cycles | 4, 6 | `test-addsub` |
| Context zeroization | 128 cycles | 128 write cycles, done 129 cycles after the request | `test-opram` |
| Zeroization of all 32 full slots (command, PF FLR) | at most 512 cycles | 387, 391 | `test-keystore` |
| Key store acknowledgement of a set with two FLRs and a falling enable, four of six full slots to clear | at most 512 cycles | 54 | `test-keystore` |
| Key store acknowledgement of an FLR set while the PF zeroizes another slot and the set's own slot in the cycle after each of their sweeps, marking both again | at most 512 cycles | 57 | `test-keystore` |
| READY after reset | at most 1,024 cycles | 399, counted from the previous reset release (about 9 cycles early) | `test-pke-smoke` |
| Reads and writes outstanding on AXI | 16 and 8 | 16 and 8 | `test-dma` |
| `make ci` from a clean clone on eight cores | at most 90 CPU-minutes (user plus system), within 120 minutes of wall time | 79 CPU-minutes (4,497 s user, 258 s system) and 15 minutes of wall time (919 s), empty HOME; 3,661 verdicts passed, 13 failed (the 13 listed known failures) | `.ci/run` |

The P-256 sign program is padded to a fixed 50,000 cycles, so the count
cannot depend on when the work ends. The blinded scalar is split into three
parts against G, 2^108·G and 2^216·G, not two, because the two-part schedule
measured about 61,000 cycles in the program's timing model.

### Long runs

The rows below come from `test-top-long` tests run one at a time with seed 1
on an earlier tree of this landing: before the memory master took its
requests from copies (one cycle more per request), before the add/subtract
unit's command queue and before the digit products changed form. The
engine-port figures of those programs did not change. The port figures of
P-256 sign and RSA-2048 CRT sign on this tree are the CI rows above.

Mixed traffic. With `+SCALING_LONG_KIND=sign2048` or `sign4096` the scaling
test loads an RSA key by RSA KEY_LOAD and rings RSA CRT signs on two more
queues, each with a queue cap of 1, once the first round of P-256 signs has
completed, so the measured window holds them and at most two engines are
held by RSA. Every RSA and P-256 signature is checked against the reference
and by Python, and the test fails if no P-256 sign completes while an RSA
sign runs.

| figure | target | measured | make target |
|---|---|---|---|
| P-256 signs beside 4 RSA-2048 CRT signs rung between them on two more queues, 4 engines | none | 60.00 signs per million cycles (24 completions in 400,002 cycles, 32 signs), engines busy 1.000 of the window, of which RSA signs 0.246 and P-256 signs all the rest (1.000); 36 signatures (32 P-256, 4 RSA) checked against the reference and by Python; 217 CPU-seconds | `test-top-long` (scaling_mixed_sign2048) |
| P-256 signs beside 2 RSA-4096 CRT signs rung between them on two more queues, 4 engines | none | 46.67 signs per million cycles (56 completions in 1,199,952 cycles, 64 signs), engines busy 1.000 of the window, of which RSA signs 0.417 and P-256 signs all the rest (1.000); 66 signatures (64 P-256, 2 RSA) checked against the reference and by Python; 490 CPU-seconds | `test-top-long` (scaling_mixed_sign4096) |
| P-256 signs beside 8 RSA_PUBLIC 4096 jobs rung ahead of them on four more queues, 4 engines | none | 80.00 signs per million cycles (24 completions in 300,006 cycles), engines busy 1.000, every result and signature checked; the long jobs ran first on all four engines, so the window hardly overlaps them; 143 CPU-seconds | `test-top-long` (scaling_mixed) |

Both sign rates are what the engines left to P-256 give: 80 signs per
million cycles times the part of the window not held by RSA.

Constant time at the ports, one-engine build. Every run had one cycle count,
zero spread and identical AXI request sequences over its jobs. The first
figure is first operand read to first result write, the second doorbell to
completion.

| operation | keys | cycles | jobs | CPU-seconds | make target |
|---|---|---|---|---|---|
| P-384 sign | short edge set | 260,039 and 260,259 | 2 | 75 | `test-top-long` (ct_sign_p384, `+CT_SLOW_KEYS=0`) |
| P-256 ECDH | short edge set, 2 random keys | 86,032 and 86,234 | 4 | 49 | `test-top-long` (ct_ecdh, `+CT_KEYS=2`) |
| P-256 keygen | short edge set, 2 random keys | 44,024 and 44,232 | 4 | 26 | `test-top-long` (ct_keygen, `+CT_KEYS=2`) |
| X25519 | short edge set, 2 random keys | 115,028 and 115,227 | 4 | 68 | `test-top-long` (ct_x25519, `+CT_KEYS=2`) |
| RSA-2048 public | 4 edge cases, 2 random | 18,785 and 19,030 | 6 | 17 | `test-top-long` (ct_rsa_public, `+CT_KEYS=2`) |
| P-256 sign | every edge value, 64 random keys | 50,033 and 50,247 | 72 | 480 | `test-top-long` (ctime) |
| P-256 ECDH | every edge value, 64 random keys | 86,032 and 86,234 | 70 | 826 | `test-top-long` (ct_ecdh) |
| P-256 keygen | every edge value, 64 random keys | 44,024 and 44,237 | 70 | 396 | `test-top-long` (ct_keygen) |
| X25519 | every edge value, 64 random keys | 115,028 and 115,230 | 67 | 1,049 | `test-top-long` (ct_x25519) |
| RSA-2048 public | every edge case, 64 random | 18,785 and 19,026 | 68 | 177 | `test-top-long` (ct_rsa_public) |
| RSA-3072 public | every edge case, 64 random | 38,917 and 39,186 | 68 | 380 | `test-top-long` (ct_rsa_public_3072) |
| RSA-4096 public | every edge case, 64 random | 67,749 and 68,039 | 68 | 612 | `test-top-long` (ct_rsa_public_4096) |
| RSA-2048 CRT sign | every edge case, 64 random | 196,553 and 196,824 | 67 | 1,696 | `test-top-long` (ct_rsa_sign) |
| P-384 sign | every edge value, 8 random keys | 260,039 and 260,259 | 14 | 461 | `test-top-long` (ct_sign_p384, `+CT_SLOW_KEYS=8`) |
| P-384 ECDH | every edge value, 8 random keys | 190,038 and 190,243 | 14 | 330 | `test-top-long` (ct_ecdh_p384, `+CT_SLOW_KEYS=8`) |
| P-384 keygen | every edge value, 64 random keys | 190,026 and 190,246 | 70 | 1,697 | `test-top-long` (ct_keygen_p384) |
| P-521 sign | every edge value | 600,048 and 600,274 | 6 | 478 | `test-top-long` (ct_sign_p521, `+CT_SLOW_KEYS=0`) |
| P-521 ECDH | every edge value | 530,047 and 530,255 | 6 | 426 | `test-top-long` (ct_ecdh_p521, `+CT_SLOW_KEYS=0`) |
| P-521 keygen | every edge value | 530,029 and 530,255 | 6 | 422 | `test-top-long` (ct_keygen_p521, `+CT_SLOW_KEYS=0`) |

### Synthesis and placement

Every unit is constrained by one SDC (`syn/engine/constraint.sdc`) at a
2.5 ns clock with separate minimum and maximum delays on every port. The
port split is in `doc/timing.rst`: half the period on each side of every
connection between units and at the top-level ports, and 20 % for the driver
and 80 % for the receiver on the reset, the reset bus and the queue
configuration, which come straight from flops. A path from an input port to
an output port of a unit therefore has no budget, and the units are written
to have none.

`make synth` synthesizes both builds whole (cells, flops and macros per
unit). `make pnr` then takes every unit through the stock flow on ASAP7 from
`syn/engine/config.mk` and times it with extracted parasitics at WC (setup)
and BC (hold) (`syn/pnr/report.tcl`), runs the gate-level checks of
`syn/gls.mk` on the netlist of `make synth`, and fails if any of them fails.
`scripts/pnr_report.py` gives each row and fails on a missing report,
section or stage log, an unparsed line, an unrouted net, a router DRC
violation, or negative setup or hold slack at either corner.
`make pnr-grt-<unit>` stops a unit after global routing and times it on the
global route's parasitics.

We lay out the blocks as follows, because a detailed route of about 60,000
cells takes 15 to 17 GB and the machine has 24:

- Units up to about 60,000 cells are routed in detail at full size
  (`PNR_UNITS`), in a register shell (`_syn`) where a module's stages start
  or end at its ports.
- The register block, the queue manager and the dispatcher are routed in
  detail at reduced sizes (`msl_regs_small`, `msl_qm_small` with 16 queues
  and 16 functions, `msl_dispatch_small` also with 4 jobs and 2 engines),
  from a copy of `msl_pkg` in the build folder (`PNR_SIZES_<unit>`). So is
  the key store (`msl_keystore_small`, 16 slots in 8 of its 16 RAM macros):
  whole, its detailed route was stopped by the kernel for memory at 24 GB,
  with 8 threads and again with 4, in its first iteration, and at 16 slots
  it peaked at 21.3 GB.
- The whole engine is laid out at the constant-time proof's sizes and
  program (`msl_engine_w16_syn`: 16-bit words, two lanes), so that the
  operand RAM's grants, the multiplier's modules and the add/subtract unit
  are timed with their real neighbours. The multiplier's lane, quotient path
  and early word 0 are also laid out at full size.
- The register block, the queue manager, the dispatcher, the key store and
  the add/subtract unit also go to global routing at full size
  (`PNR_GRT_UNITS`), so that a miss of the full-size die is still seen.

A full `make pnr` has not been run on this tree. The rows below are from the
single targets named, each run once.

| unit | cells (synthesis) | flops | macros | stage of the figure | worst setup, WC, ps | worst hold, BC, ps | peak memory | make target |
|---|---|---|---|---|---|---|---|---|
| `msl_entropy` | 12,711 | 2,072 | none | detailed route, every net routed, no DRC violation, on an earlier tree (the unit is unchanged) | +250.4 | +53.9 | 5.0 GB | `pnr-unit-msl_entropy` |
| `msl_dma` | 55,706 | 7,085 | none | global route, on an earlier tree (unchanged) | +68.9 | +36.2 | 1.5 GB | `pnr-grt-msl_dma` |
| `msl_mmul_lane` (in `msl_mmul_lane_syn`) | 25,929 | 1,180 | none | detailed route, every net routed, no DRC violation, on an earlier tree (unchanged) | +755.5 | +35.7 | 8.0 GB | `pnr-unit-msl_mmul_lane_syn` |
| `msl_mmul_quot` (in `msl_mmul_quot_syn`) | 28,538 | 1,632 | none | detailed route, every net routed, no DRC violation | +765.5 | +39.9 | 8.2 GB | `pnr-unit-msl_mmul_quot_syn` |
| `msl_mmul_head` (in `msl_mmul_head_syn`) | 5,873 | 342 | none | detailed route, every net routed, no DRC violation | +984.6 | +78.2 | 2.4 GB | `pnr-unit-msl_mmul_head_syn` |
| `msl_rot_stage_rd` | 2,878 | 340 | none | detailed route, every net routed, no DRC violation, on an earlier tree (unchanged) | +611.9 | +49.4 | 2.1 GB | `pnr-unit-msl_rot_stage_rd` |
| `msl_rot_fuse` and `msl_rot_stage_rd` (in `msl_rot_fuse_syn`) | 5,170 | 731 | none | detailed route, every net routed, no DRC violation, on an earlier tree (unchanged) | +585.3 | +50.6 | 3.2 GB | `pnr-unit-msl_rot_fuse_syn` |
| `msl_rot_regs`, `msl_rot_fuse` and `msl_rot_stage_rd` (in `msl_rot_regs_syn`) | 10,053 | 1,455 | none | detailed route, every net routed, no DRC violation, on an earlier tree (unchanged) | +476.6 | +49.1 | 4.3 GB | `pnr-unit-msl_rot_regs_syn` |
| `msl_regs_small` | 26,060 | 3,158 | none | global route | +27.2 | +50.3 | 1.2 GB | `pnr-grt-msl_regs_small` |
| `msl_seq` (in `msl_seq_syn`) | 58,774 | 7,375 | none | global route, on an earlier tree (unchanged) | +1.9 | +31.2 | 2.6 GB | `pnr-grt-msl_seq_syn` |
| `msl_scalar` (in `msl_scalar_syn`) | 61,278 | 7,191 | none | global route, on an earlier tree (unchanged) | +188.4 | +28.4 | 1.8 GB | `pnr-grt-msl_scalar_syn` |
| `msl_keystore` (full size) | 35,581 | 4,147 | 16 `fakeram7_256x256` | global route | -213.2 (`fnrst.ack` alone) | +5.9 | 2.8 GB | `pnr-grt-msl_keystore` |
| `msl_keystore_small` (16 slots) | 19,232 | 2,712 | 8 `fakeram7_256x256` | detailed route, every net routed, no DRC violation | -1.4 (`fnrst.ack` alone) | +7.1 | 21.3 GB | `pnr-unit-msl_keystore_small` |
| `msl_opram` | 40,241 | 2,080 | 16 `fakeregfile_128x64` | global route | -453.5 (the six grant outputs, port to port) | +17.9 | 1.4 GB | `pnr-grt-msl_opram` |
| `msl_qm_small` | 34,302 | 3,782 | none | global route, before `idle` left a flop | -47.2 (the 16 `qcfg.idle` outputs) | +43.3 | 1.2 GB | `pnr-grt-msl_qm_small` |
| `msl_dispatch_small` | 53,401 | 8,283 | none | global route, before the dispatcher and key port changes | -446.8 (73 endpoints, port to port) | +48.7 | 1.6 GB | `pnr-grt-msl_dispatch_small` |
| `msl_regs` (full size) | 103,055 | 12,026 | none | global route | -102.6 (11,423 endpoints, flop to `qcfg` output) | +50.6 | 3.4 GB | `pnr-grt-msl_regs` |
| `msl_addsub` (in `msl_addsub_syn`, full size) | 135,025 | 16,719 | none | global route | -106.0 (276 endpoints: `ram.rd_req`, `wb_valid`, 274 bits of `ram.wr_data`) | +40.6 | 3.2 GB | `pnr-grt-msl_addsub_syn` |
| `msl_engine_w16_syn` | 144,313 | 19,875 | 27 `fakeregfile_128x64` | stopped in clock-tree synthesis (DPL-0036, two hold buffers could not be placed) | none | none | 2.3 GB | `pnr-grt-msl_engine_w16_syn` |

No ECO or metal patch was used, and the tree holds no such script.

Not run on this tree: `msl_rot_window`, `msl_rot_unload_wr`, the detailed
routes of the reduced register block, queue manager and dispatcher, the
operand RAM, the DMA, the sequencer and the scalar unit, and the global
routes of `msl_qm` and `msl_dispatch` at full size after their changes.
The detailed route of `msl_scalar_syn` was started and was stopped by the
kernel for memory (signal 9, 15.3 GB) during its first iteration while other
layouts shared the machine, so it has no verdict. `msl_rot_job_mux` holds no
flop and is not timed by any run alone.

- Clock tree. In the register block, the queue manager and the key store
  the outputs under the 20 % budget (`qcfg`, `fnrst.ack`) leave flops, and
  the budget holds the clock tree's insertion delay, clock to Q and the wire
  to the pin. With the flow's defaults the register block's tree had 8
  buffers in each clock path and up to 581 ps of insertion delay, and the
  die was sized at 25 % for its pins. `PNR_ARGS_<unit>` (`syn/pnr.mk`) now
  places the register block's pins on two layers each way, so its die is
  sized at 40 % like the others, and builds its tree from `BUFx12f` buffers
  in clusters of up to 40 sinks and 80 um. The same settings on the queue
  manager gave a global route that was still removing overflow after nine
  extra iterations when the run ended, so it keeps the larger die and the
  default tree. On `msl_regs` this took the worst path from -253.1 ps to
  -102.6 ps (the clock tree alone gave -237.7) and the total from -1,473,729
  to -269,535 ps, with 6 buffers in each clock path. It still misses. The
  reduced register block, with a smaller die, meets at +27.2 ps with 268 ps
  of insertion delay. The key store keeps the default tree as well, for its
  RAM macros (`syn/pnr.mk` says why).
- The queue manager drove `qcfg.idle` through a compare of the in-flight
  count after its flops. It now leaves a flop kept beside the count
  (`idle_of_count` in `msl_qm_queues_chk` checks they agree). The other
  status fields leave flops directly.
- The key store answers its key port from flops, and the dispatcher sends
  key load beats and staging read readies from flops, acts on a registered
  tamper and registers each engine's abort (`doc/interface.rst`, key store
  port). The key store's remaining miss is `fnrst.ack` under the 20 %
  budget.
- The operand RAM grants a port in the cycle of the request, so `rd_req`,
  `rd_addr` and `rd_mask` reach `rd_gnt` (and the write side `wr_gnt`) with
  no budget under the half-and-half split. Everything else in the unit
  meets. A grant decided a cycle ahead would need the requesting units to
  know their next request a cycle early, or cost a cycle on each RAM access
  of the multiplier, whose 1,024-bit chain figure already misses by one
  cycle. These paths are timed with their real neighbours in the reduced
  engine.
- `msl_addsub` meets register to register at full size. Its misses are
  outputs behind logic after flops (`ram.rd_req`, the drain select onto
  `ram.wr_data`, `wb_valid`), from flops with 415 ps of insertion delay, and
  `ram.wr_gnt` to `wb_valid` port to port (-46.8 ps at BC).
- `msl_rot_fuse` and `msl_rot_regs` pass signals straight between the fuse
  port, the stager and the register front end. The shells in `syn/rot` time
  them as they run in `msl_pke_rot`, with no register added, and the outer
  ports keep the unit budgets. Alone they missed by -113.7 and -82.1 ps at
  global route on an earlier tree.
- The key store's macros get a 10 um halo (`PNR_HALO_msl_keystore`). With
  the engines' 2 um halo its global route ended with congestion at 40 %
  utilization.

The engine modules beside the multiplier are timed by `make time-engine`
(Yosys and ABC, a coarse placement, `repair_design`, and the unit SDC), with
the figures in the known issues. The multiplier modules are timed unplaced
by `make synth-mmul`, with module ports on the unit budgets, so a module
whose first stage starts at a port or whose last stage ends at one misses
alone. The register shells (`_syn`) are the figures to use. Slack in ps, ASAP7
RVT slow corner, cells in parentheses:

| module | worst slack | note |
|---|---|---|
| `msl_mmul_quot_syn` (quotient path in its register shell) | +237 (39,446) | stage 1 +312, digit products of stage 2 +264 and of the a·c multiplier +237, stage 3 +552 into the lane register |
| `msl_mmul_lane_syn` (a lane behind its input registers) | +279 (36,667) | digit products the longest stage; +7 with the mapped multiply |
| `msl_mmul_head_syn` | +86 (6,628) | the candidate adders; the quotient selects no longer limit |
| `msl_mmul_lane` alone | -1,118 (36,454) | from its input ports (half-period budget), +1,679 register to register |
| `msl_mmul_quot` alone | -633 (18,427) | at its output port, +296 register to register |
| `msl_mmul_low` | -558 (17,447) | at its output port, +448 register to register |
| `msl_mmul_prep` | -28,237 (27,716) | from its inputs, +226 register to register |
| `msl_mmul_acc` | -15,526 (43,257) | an unbuffered bank-select decode |
| `msl_mmul_resolve` | -7,257 (32,113) | unbuffered fanout (9.4 ns of the 9.7 ns path in cells over 200 ps) |
| `msl_mmul_rows` | +348 (2,240) | from its inputs, +1,313 register to register |
| `msl_mmul_copy` | -1,924 (1,785) | from its inputs, +632 register to register |
| `msl_mmul_drain` | -8,246 (5,051) | an unbuffered net that selects a whole 512-bit row |
| `msl_mmul_store` | -15,343 (23,357) | from its inputs, -203 register to register (the copy parity bit and its inverse, 513 loads each, 1.9 ns of 2.7 ns) |
| `msl_mmul_issue` | -11,635 (19,524) | -6,026 register to register (the address valid bit, 2,050 loads, 6.5 ns of the 8.5 ns path) |
| `msl_mmul_slots` | -5,549 (28,497) | -3,684 register to register (five unbuffered nets of 33 to 251 loads, 4.6 ns of 6.2 ns) |

#### Unplaced netlists

Before placement only data pins are timed, and high-fanout nets are not yet
buffered, so the unplaced slacks below name the nets to buffer or replicate
rather than logic depth. All figures are ASAP7 RVT at the slow corner with a
2.5 ns clock.

| unit | cells | flops | macros | worst slack, ps | make target |
|---|---|---|---|---|---|
| `msl_regs` | 75,944 | 11,844 | none | -35,012 (unplaced) | `synth-host` |
| `msl_qm` | 84,109 | 8,455 | none | -8,272 (unplaced) | `synth-host` |
| `msl_dma` | 35,981 | 6,751 | none | -7,455 (unplaced) | `synth-host` |
| `msl_dispatch` | 40,684 | 7,158 | none | -6,772 (unplaced) | `synth-host` |
| `msl_keystore` | 32,069 | 4,048 | 16 `fakeram7_256x256` | -8,953 (unplaced) | `synth-host` |
| `msl_entropy` | 9,546 | 2,071 | none | -2,456 (unplaced) | `synth-host` |
| `msl_seq` | 43,333 | 7,341 | none | -77,397 (unplaced) | `synth-engine` |
| `msl_mmul` | 927,068 | 66,454 | 26 `fakeregfile_128x64` | -1,063,765 (unplaced) | `synth-engine` |
| `msl_addsub` | 107,797 | 15,741 | none | -135,091 (unplaced) | `synth-engine` |
| `msl_scalar` | 49,063 | 7,004 | none | -105,081 (unplaced) | `synth-engine` |
| `msl_opram` | 39,037 | 2,080 | 16 `fakeregfile_128x64` | -49,323 (unplaced) | `synth-engine` |
| `msl_engine` whole | 1,166,304 | 98,620 | 42 `fakeregfile_128x64` | -1,063,765 (unplaced) | `synth-engine` |
| `msl_pke` whole, four engines, on the tree before this one's multiplier split and new programs | 4,941,853 | 434,904 | 168 `fakeregfile_128x64`, 16 `fakeram7_256x256` | not timed (static timing took 11.5 GB in its first 3 minutes and was stopped on the shared machine) | `synth-pke` (8,350 s, 6.7 GB) |
| `msl_pke_rot` whole, one engine, on the tree before the multiplier's RAM rows and the RSA key load | 1,293,279 | 117,107 | 46 `fakeregfile_128x64`, 16 `fakeram7_256x256` | -915,196 (unplaced; an unbuffered multiplier copy-to-store net) | `synth-rot` (3,342 s, 6.6 GB) |

The unit rows above were synthesized on an earlier tree, before the
multiplier split and with the port budgets of 20 % that the half-and-half
split replaced, so they are kept only for their cell counts.

## Known issues

Each line is a failing test, a missed target or a feature not built yet.

- Two interleaved dependent 1,024-bit chains advance one product every 129
  cycles against 128 (`test-mmul`, case `mmul-figure-pair-chain-1024`). The
  consumer starts 9 cycles after its producer's last-iteration beat 0, and 8
  would need word 0 or m0 a cycle sooner than the multiplier's stages allow.
  A lone 256-bit product takes 41 cycles from accept to write-back against 36
  (`mmul-figure-latency-256-alone`), after two attempts.
- The review of the dependent start (rows D1 to D6 of
  `doc/design_review.rst`) is closed on this tree except for two figures
  that the multiplier note states rather than fixes. A lone 2,048-bit chain
  takes 260 cycles a product rather than 257 (D4,
  `mmul-figure-chain-2048`). A start that loses the preparation multiplier
  to another start's m0 pass starts at D = 15 at 256 bits and 16 at 384
  bits, once per pair of chains (D5, `mmul-figure-start-distance-256-pair`
  and `-384-pair`). The new assertions of the multiplier checker (one pick
  to lane latency, the streamed guard word) have not been shown to fire on a
  planted fault.
- Every 16 by 16 digit product of the multiplier (lanes, quotient path, both
  low multipliers) is formed from partial-product rows, a carry-save tree and
  a prefix add (`msl_mmul_digit`), and the quotient shell, the lane shell and
  the early word 0 meet 2.5 ns in `make synth-mmul` (+237, +279 and +86 ps,
  unplaced). The drain, the operand store, the beat issue, the slot control,
  the accumulator and the resolve pipe still miss there, on unbuffered nets
  that select or load a whole 512-bit row or fan out a slot number or valid
  bit (2,050 loads on the issue stage's address valid bit), not on logic
  depth. One-hot copy selects in the store and a masked modulus row in the
  issue stage made both worse (-650 and -7,442 ps) and were not kept. These
  paths need the buffering of placement, and no multiplier module has been
  placed yet.
- The early word 0 (`msl_mmul_head`) takes its quotient from two forms,
  T·n' mod 4 and -T·N mod 4, which agree for every odd modulus, so synthesis
  keeps two select drivers of half the fanout each. For an even modulus the
  two halves of word 0 would disagree with the resolved row and the
  checker's `head_matches_row` would fire. Every modulus the programs use is
  odd, and no test runs the multiplier on an even one.
- `test-ct-pair` keeps loops rolled, so the carry-save loops of the digit
  products run as loops in both engines, and its run took 29.9 CPU-seconds
  against 13.7 before the digit products changed form (`make test-ct-pair`
  on a loaded machine).
- `msl_ram_1p_chk` checks `address_in_range` from the second clock edge on,
  because the RAM wrapper has no reset port and its enable and address hold
  start-up values at the first edge.
- The fetch-to-completion bound (`completion_within_bound` of
  `msl_qm_chk`, run by `test-qm`) is computed from the longest memory and
  dispatcher waits seen. In `test-qm` it came to 455,282 cycles against an
  oldest entry of 728, so it catches only a hang. Its proof
  (`formal-qm-progress`, outside CI) holds only with every memory and
  dispatcher wait at most one cycle, no resets or tamper, and the reduced
  sizes of `formal-qm`. Longer waits and the full sizes are not proved.
- `make pnr` fails on this tree. Its layouts that miss are listed under
  Synthesis and placement, each with its best figure: `msl_opram` (-453.5
  ps, its grants port to port), `msl_keystore` (-213.2 ps at `fnrst.ack` at
  full size, -1.4 ps at 16 slots after detailed routing), `msl_regs` at full
  size (-102.6 ps on 11,423 `qcfg` outputs), `msl_addsub` at full size
  (-106.0 ps on outputs behind logic), and `msl_engine_w16_syn`, which
  stops in clock-tree synthesis. `msl_qm_small` (-47.2 ps) and `msl_dispatch_small` (-446.8 ps)
  missed before the changes of this tree aimed at their paths and were not
  run again after them. The detailed route of `msl_scalar_syn` was stopped
  for memory with other runs beside it and has no verdict.
- The gate-level checks of `make pnr` (`syn/gls.mk`) fail. Each ASAP7 cell
  of the synthesized `msl_pke_rot` netlist becomes one primitive with the
  truth table of its Liberty function (`dv/gls/udp_netlist.py`, checked cell
  by cell against the vendor models by `make gls-cells`), because Icarus
  with the vendor models needs about 19 GB for it. Started from X, every
  control output is known in reset, but after the release an unknown value
  appears at bit 1 of the engine's `zeroize_done` (cycle 24), then at the
  context scrub and at `fuse_req_valid` (cycle 394), so READY is not seen
  (`gls_reset_rot`, `gls_reset_rot_ready`). Its origin has not been traced,
  so it is not known whether it is a design fault or a pessimism of the
  simulation. The one-job test (`gls_test_rot`, a fuse key load and an
  RSA_PUBLIC job, passing on the RTL) fails for the same reason and runs at
  about 22 cycles a second. The `msl_pke` netlist (4.9 million cells) would
  need about 13 GB in Icarus and is not run.
- `msl_addsub` misses at full size at global route (-106.0 ps) on
  `ram.rd_req`, `wb_valid` and the drain select onto `ram.wr_data`, which
  are logic after flops, and `ram.wr_gnt` reaches `wb_valid` in one cycle
  (-46.8 ps at BC). Register to register it meets. In `make
  time-engine-msl_addsub_syn` (Yosys and ABC with `dc2`, a coarse placement)
  its register-to-register figure is -4,600.5 ps, because `dc2` folds the
  64-segment prefix carry back into a ripple. The same script serves
  `synth-mmul` and `synth`.
- The add/subtract unit registers its abort and drops its work a cycle
  after the sequencer. A result slot can still reach the RAM in the
  sequencer's abort cycle, into the aborted job's own context, which is
  zeroized afterwards.
- The add/subtract unit's command register added a cycle at the start of
  each command, so the programs' work grew (P-256 sign 39,622 to 40,466
  cycles before padding, RSA-3072 public now 26 cycles inside its padded
  length). RSA-2048 KEY_LOAD and public were lengthened to 9,200 and 18,800
  cycles. After the change `test-engine-rsa-4096` passes (key load, public
  jobs, refused keys and one CRT sign, each within its padded length), and
  the P-521 programs pass one random key each with the short edge set (the
  engine bench with `+sizes=p521 +edge_sizes=p256`, 182 CPU-seconds). The
  64-key sweeps of the sign, NIST-curve and X25519 benches at P-256 and
  P-384, the P-384 and P-521 edge sets and the RSA edge values at 2,048 and
  3,072 bits ran after it on this tree and pass with every job at its
  program's length (Measured figures). `test-engine-rsa-long` (64 keys at
  every size, about 177 million cycles) ran after it on this tree and passes
  with every job at its program's length. The 64-key sweep at P-521
  (about 250 million cycles) has not been run to its end after it.
- Timing at 2.5 ns is not met in the unplaced netlists (table above). `make
  synth` gives cells, flops and macros of both builds and no timing, because
  static timing of an unplaced netlist of millions of cells takes over 11
  GB and names only unbuffered nets. `make synth-rot` ran on this tree's
  predecessor (1,422,677 cells, 84 minutes, 3.6 GB). `make synth-pke`
  finished once, on a tree from before the multiplier split (4.9 million
  cells, 434,904 flops, 2.3 hours and 6.7 GB), and has not been run since.
- The constant-time proof holds in every cycle of the 16-bit program
  (`make formal-ct`, k-induction of length 1, 151 CPU-seconds and 165 s of
  wall time with the elaboration in the last CI run). Two engines at
  16-bit words and two lanes run the program of `rtl/ucode/ct_w16.py`
  (blinding, Booth digits, the signed table scan and the select by a secret
  bit) on equal public inputs and free secrets. Besides the control bundle,
  every register of the two engines is asserted equal, except the data
  registers listed in `formal/ct_data_regs.txt`, which are cut to free values.
  The proof leaves out the following:
  - Compares. The program makes none, and the harness asserts that none is
    in flight. A program that compares public operands is not covered,
    because the operand RAM contents are free.
  - Power-up. The two copies are assumed to start alike, and undefined values
    (reads past the 13-entry load queue of the multiplier) are tied to zero in
    both.
  - Configuration. It is reduced by parameter (12 multiplier slots of 16
    words, no large slots, 64 RAM rows per bank), and the ROM holds the proof
    program only.
    The shipped programs are checked in simulation only, by `test-ct-pair` on
    full-size engines.

  `make ci` runs `formal-ct`. `make formal-ct-ci` is still the bounded run
  of 12 cycles (593 s on a loaded machine), and `make formal-ct-leak` finds
  the planted leak at step 1 of the same harness (about 110 CPU-seconds). The list of data
  registers names registers of the RTL by path, so a unit change that adds
  a data register makes the proof fail until the list names it.
- The unit proofs of `make formal` are bounded and run at reduced sizes.
  Each harness elaborates the unit on a copy of `msl_pkg` with the sizes
  given in `formal/units.mk`. The register block, the reset bus, the memory
  and the neighbouring units are free inputs under the protocol assumptions
  written in the harness. The whole target took 170 CPU-seconds in the CI
  run of this tree (`make formal`).

  | target | sizes | result | CPU |
  |---|---|---|---|
  | `formal-qm` | 2 queues and functions, rings of 4, 4 job-table entries | no counterexample within 18 cycles | 14 s |
  | `formal-dma`, reads | 2 functions, 4 AXI IDs, requests of 1 to 64 bytes, writes idle | no counterexample within 11 cycles | 5 s |
  | `formal-dma`, writes | the same with reads idle | no counterexample within 16 cycles | 7 s |
  | `formal-keystore` | 2 slots and 2 functions, full slot size, RAM words cut to 2 bits | no counterexample within 32 cycles | 4 s, cover 3 s |
  | `formal-keystore`, FLR run | the same, copies and tamper idle | no counterexample within 60 cycles | 42 s, cover 10 s |
  | `formal-dispatch` | one engine, 2 functions, 4 job tags, 2 slots | no counterexample within 16 cycles (bitwuzla) | 79 s (not in the CI run) |

  Outside CI:

  | target | sizes | result | CPU |
  |---|---|---|---|
  | `formal-keystore-flr-prove` | as the FLR run | every property holds in every reachable state (abc pdr) | 188 s |
  | `formal-qm-progress` | as `formal-qm`, no resets or tamper, every wait at most one cycle, harness invariants on | every property holds in every reachable state, the ring checks and `completion_within_bound` among them (smtbmc bitwuzla, k-induction of length 1); the cover reaches the first completion take at cycle 19 | 55 s, cover 5 s |
  | `formal-keystore-ack` | as the FLR run, loads idle too, zeroize commands free | no counterexample within 40 cycles; the cover reaches the ack of a set whose own slot was marked again as its sweep ended (cycle 26); on the tree before the fix the bound failed at cycle 30 | 4 s, cover 1 s |
  | `formal-dispatch-deep` | as `formal-dispatch` | no counterexample within 18 cycles | 424 s |
  | `formal-dma-prove`, writes | as `formal-dma`, reads idle, harness invariants on | every property holds in every reachable state (smtbmc bitwuzla, k-induction of length 1) | 19 s |
  | `formal-dma-prove`, reads | as `formal-dma`, writes idle, harness invariants on, misaligned raw reads left out | every property holds in every reachable state (smtbmc bitwuzla, k-induction of length 1) | 140 s |
  | `formal-dma-read-once` | reads alone, one read, a memory and client that never wait | fails: a raw read of 28 bytes at 0xf1b4 delivers 3 of its 4 words and no last word (bound 24, cycle 27); with misaligned raw reads left out no counterexample within 30 cycles | 499 s wall |
  | `formal-dma-write-response` | writes alone, three writes of 1 to 16 bytes, no resets, clients that never wait, memory waits of at most one cycle, B in burst order | bound 28: no counterexample through cycle 30, stopped at 20 minutes in cycle 31 (run on a copy of the harness, not through make); bound 20 fails at cycle 25; the cover was not run | |
  | `formal-qm-prove` with the progress assumptions | as `formal-qm-progress` | abc pdr stopped at 20 minutes; not run again after `formal-qm-progress` closed by induction | |

  - Queue manager. Descriptor reads and completion writes of each queue
    follow ring order, each completion names its own SQ slot and phase, a
    fetched descriptor has at most one completion, and none is missing once
    the queue is idle. The last two are checked only while the queue has had
    no completion-write error and no job dropped by a function reset since
    its ring restarted. The CI bound of 18 cycles reaches no completion
    write, so in CI the proof covers the fetch side only. `formal-qm-deep`
    (outside CI) runs the harness to 28 cycles and has not finished (stopped
    in step 27 after 85 minutes on this tree, with no counterexample through
    step 26).

    Under the progress assumptions (no resets or tamper, every memory and
    dispatcher wait at most one cycle) `formal-qm-progress` proves every
    property of the harness at every depth, the ring checks and the
    fetch-to-completion bound among them. Its harness invariants
    (`STRENGTHEN`) tie the job table to the queue counts, the sequence
    numbers, both FIFOs, the fetch and writer states, the ring tracking of
    the harness and the memory and dispatcher models. `taken_in_time` gives
    each watched entry an upper bound on the cycles it still needs before
    its take, built from the writer's state, the round-robin pointer and the
    entries ahead of it in its queue, and asserts that its age plus that
    bound stays below the checker's bound. The invariants are asserted, so
    they add no assumption. The same model also closes with yices at length 2
    (623 CPU-seconds, run by hand outside make). Scratch copies of the RTL with fixed-priority
    completion takes, a completion head one slot too far and a CQ phase that
    flips at the wrong tail each made the induction fail. Resets, tamper
    and longer waits are still covered only by the bounds of `formal-qm` and
    `formal-qm-deep`.
  - DMA. At most 16 reads and 8 writes are outstanding on AXI, an accepted
    request gets at most one last word or response, no word of a voided ID
    or of a reset function reaches its client, and an ID shown idle has no
    unanswered read. A cover run with both paths reached the first
    delivered read in 8 cycles and the first write response in 12 on the
    tree before the memory master took its requests from copies, which adds
    a cycle to each request. The covers were not run again, and the read
    bound is too short for 16 outstanding reads.
  - Key store. A copy is granted only to a function in the slot's owner mask
    with the slot's type and generation, every row on the copy port belongs
    to a granted copy, a copy whose slot changed while its rows were read
    ends revoked, and one freely chosen row loaded since the reservation
    reaches a clean copy unchanged. The latest zeroization request of a slot
    ends within 13 cycles per slot of the store (26 here, 416 at full size).
    Every slot whose owner mask holds an FLR function of a set is swept to
    zero and is neither valid nor loading within 12 cycles per slot and two
    (26 here, 386 at full size), whatever zeroize commands arrive meanwhile,
    and is unmarked at the ack unless a command met or followed the end of
    its sweep. A reset set is acknowledged once each slot of the set has
    been swept, so zeroize commands timed to the end of a sweep, which keep
    `KEY_BUSY` high, no longer hold `flr_done` (`formal-keystore-ack`, and
    `test-keystore` case `keystore_set_commands`). The copy tracking, the request age and the
    owner test are one module (`rtl/chk/msl_keystore_track.sv`) that the
    harness and `msl_keystore_chk` share. The RAM is a stand-in that keeps
    two bits of each word, and abc bmc3 is used because smtbmc on the
    full-width RAM took 105 CPU-seconds to reach cycle 27.
  - Dispatcher. Every end names a live job, and every live job is held by
    decode, the queue, the stager, a context or the end register, so a
    started job ends at most once and is not lost unless a function reset
    drops it. No staging write, unload read or zeroize reaches the context
    that the engine runs. The CI bound of 16 cycles reaches a staging write
    into the other context while a program runs (cycle 15, one later than
    before the scrub flag was registered), but no unload and no end of a job
    that ran on the engine.
  - Planted bugs, each on a copy of one RTL file: a copy granted without
    the owner-mask check fails `copy_grant_checked` at cycle 27, an FLR that
    ignores the owner mask fails `slot_of_set_cleared` at cycle 26, an end
    register that is not cleared by end_ready fails `end_of_live_job` at
    cycle 6, and a decode that leaves D_END whether or not its end was
    taken fails `live_job_held` at cycle 9.
  - Each property is also a concurrent assertion in the unit's checker
    (`msl_qm_chk`, `msl_dma_chk`, `msl_keystore_chk`, `msl_dispatch_chk`),
    run by `test-qm`, `test-dma`, `test-keystore`, `test-dispatch` and
    `test-dispatch-one-engine`.
  - The DMA harness states as asserted invariants (parameter `STRENGTHEN`)
    how its counters match the unit's: bursts per ID from AW to B, the
    slave's AW queue and owed B responses, the record queue and beat
    registers of the W side, and the requests of each port and ID still
    owed a response. With them the write path alone is inductive at length
    1. abc pdr did not converge without them, and yices does not finish the
    induction step, so the proof runs on bitwuzla. With the write bound cut
    to 2 a copy of the harness fails at cycle 8 under the same assumptions.
    The read invariants tie the beats owed by the memory to the per-ID
    queues and give each accepted request one last word. The harness
    counts each ID's beats at the AR, R, request and beat handshakes, and
    each queue sum is compared with its counter rather than with the other
    sum. Without the counters the induction step had no answer after 25
    minutes on bitwuzla. With them the read path alone is inductive at
    length 1. A copy of the harness whose counter leaves out one beat per
    AR fails the induction step at once.
  - Not done: a bound on the time from a job's start to its end, a bound
    that reaches an unload, and a write response bound for any traffic.
    Only the key store's FLR model and the two DMA paths, each alone, are
    proved unbounded. The read proof leaves out misaligned raw reads, which
    never end (see the known issues).
- Function resets are served in sets (`test-top` cases `flr_all_vfs`,
  `flr_stagger`, `flr_meet` and `reset_alone`). The worst `flr_done` measured
  is 1,013 cycles, for a PF FLR that waited behind a set of VFs, and 708 for
  all 63 VFs reset in one cycle. The bound of 2,000 cycles assumes that the
  memory finishes every burst within 300 cycles of its AR or AW request, as
  the specification states, which gives a set of at most about 935 cycles.
  `longest_set` (`test-top-long`) answers every burst at that bound, fills
  the port with four RSA-4096 jobs, a PF KEY_LOAD and 16 control jobs, gives
  the victim 31 of the 32 slots and samples its FLR one cycle after its
  first result burst was taken. Its set took 402 cycles, with 1 read and 8
  writes outstanding in the first cycle. The derivation's case was not
  reached: the block never had more than 9 reads outstanding in this
  traffic, because it stages one job at a time, and the victim's result
  bursts waited only for the first of the 8 outstanding writes.
- The meets of the specification's table with a rising enable in a disable
  (`meet_enable_rise`), tamper in a disable (`meet_disable_tamper`), a
  completion begun before a disable (`meet_disable_cpl`) and KEY_LOADs met
  by FLRs and disables (`meet_key_load`) run in `test-top`. A completion
  kept at the queue manager over a disable and then met by an FLR of the
  same function is held at its request while that FLR waits behind another
  set and withdrawn when the FLR is served (`test-qm`, case
  `qm_cpl_kept_then_flr`), and at the ports by `meet_cpl_kept_flr` in
  `test-top-one-engine`, which sweeps the falling enable over 16 cycles
  around the completion's hand-over so that one run in three keeps it.
- The memory master never delivers the last word of a raw read whose
  address is not 8-byte aligned and whose length is not a multiple of 8
  bytes, so its ID stays busy (`formal-dma-read-once`, listed in
  `dv/known_failures.txt`). `layout_of` puts the last window at index
  2 × beats, one past the two windows that `msl_dma_rd_align` forms for the
  last beat. No client issues such a read: the only raw reads are the
  queue manager's 64-byte descriptor fetches from a 64-byte aligned ring,
  and the stager's reads are big-endian. Big-endian reads and every write
  are not affected. The client port does not state the rule.
- Random initial state in Verilator 5.052 gives every entry of an unpacked
  array the same value (seen on a 256-entry array at two seeds), so a read
  of the wrong unwritten entry of such an array returns the same value as
  the right one and is not seen by that means.
- The memory master takes a client request from copies made in the cycle
  before the handshake, so its ready outputs do not depend on the request
  inputs, and each request is taken one cycle later than before. The top
  level figures of this tree were measured with it. `m_axi_bready` takes one
  B response every other cycle at most.
- The queue manager at full size was not run again after `qcfg.idle`
  moved to a flop. Its earlier run missed at -253.1 ps on status fields of the
  queue configuration, `job.job_valid` and `fnrst.ack`, all from flops under
  the budgets, as in the register block.
- The dispatcher acks a reset set 138 to 142 cycles after the memory
  releases the last voided read beat or takes the held write data of a
  stopped unload, because the DMA sends the rest of an accepted write as
  zero beats. The 1,000-cycle bound of a set therefore holds only while the
  memory holds such beats for at most about 850 cycles (988 cycles measured
  with 850 by the `test-dispatch` binary with `+case=flr_set_worst
  +slow_memory=850`). The specification now bounds each burst at 300
  cycles from its request, which keeps such beats well inside that. With
  write data held 1,000 cycles the ack took 1,142 cycles (`test-dispatch`,
  case `unload_stop`, whose check asks for less than 2,000).
- Mixed RSA-4096 and P-256 traffic across queues is measured with
  RSA_PUBLIC at 4,096 bits as the long job. RSA signs can now be loaded at
  the top level, but the mixed run has not been repeated with RSA-4096
  signs. The long jobs are rung ahead of the signs,
  so they take all four engines first and the measured window holds the
  signs alone. A run with the long jobs rung between the signs has not
  been made.
- The P-384 and P-521 programs use subroutines to fit the ROM and are slower
  than the P-256 ones. The P-384 verify, key generation and ECDH lengths
  have about 3 % margin over the latest end of work measured over 64 keys
  and the edge values (193,805, 184,251 and 184,317 cycles), and the sign
  22 % (213,050). P-521 runs at the engine level only in
  `test-engine-ec-p521`, outside CI, because its edge set and random jobs
  simulate about 32 million cycles.
- The RSA verify-after-sign and RSA_PUBLIC use e's whole 4-byte field (16
  two-bit windows), not e's bit length.
- Z^-1 in the sign program and the Z0 inverse of X25519 are not blinded.
  k^-1 is computed as (k b)^-1 b with b from the blinding word.
- Each fault check is shown on the RTL with one flipped bit in the operand
  RAM (`test-engine-ec`, `test-engine-x25519` and `test-engine-rsa`, and the
  top-level tests `fault_ec`, `fault_x25519` and `fault_rsa`). The bit is
  flipped in a coordinate of the EC point or of the X25519 ladder pair just
  before the check, and in s_q just after Garner for RSA. Flips earlier in
  the scalar multiplication or the exponentiation, and flips of a multiplier
  result on its way to the RAM, have not been tried. At P-384 only key
  generation is faulted, and P-521 has no faulted job.
- Two mutant rows are waived (`dv/known_failures.txt`). Row 31 is
  equivalent in the language and in Verilator, which drop the write past the
  end of the array, but read_slang and circt-verilog cut the index to 0 and
  write the extra pass into entry 0, and Icarus 13 cannot compile the unit,
  so it can be neither killed in simulation nor proved by a tool here. Row
  21 counts tags down instead of up. The order is visible at the
  sequencer's ports, so the proof fails there, and no proof at a level
  where the tags are internal has been run. Row 33 does not build. Row 7's
  proof takes about 110 CPU-seconds, more than its bench would.
- A clean-clone `.ci/run` of this tree, before its last README changes,
  passed in about 26 minutes of wall time with a layout run beside it:
  3,733 verdicts passed and the 5 listed known failures failed. Its CPU time
  was not recorded. On an earlier tree, `make ci` in a worktree, before the
  last root-of-trust bench and DMA proof changes, took
  75 CPU-minutes (4,257 s user, 226 s system) and 17 minutes of wall time
  with layout runs beside it: 3,723 verdicts passed and the 5 listed known
  failures failed. `test-rot` (38 verdicts), `formal` and the coverage
  report were run again after those changes and pass. The table's figure
  (79 CPU-minutes) is from a clean clone of the previous tree, which had
  fewer tests. That tree
  took 65 CPU-minutes and 27 minutes pinned to four cores while placement
  and routing runs used all eight, and earlier trees took 59 to 101
  CPU-minutes under other loads, so the figure moves by a third with the
  load of the machine and the margin to the 90 CPU-minute budget is not
  firm. No 2-core run was made on this tree. By part, in the four-core run,
  in CPU-seconds:
  `test-top` 776, the four-engine build 245, `test-top-one-engine` 196, the
  one-engine build 175, `test-rot` 170, `formal` 170, `test-engine-ec`
  157, `test-top-scaling` 110, `engine-bench` 103 and `test-seq` 102.
- `test-top-long` has not been run as a whole on this tree. Its scaling
  part and the constant-time sweeps listed under Long runs ran on an earlier
  tree of this landing, one test at a time. P-384 sign and ECDH ran with 8
  random keys instead of 64, and P-521 sign, ECDH and keygen with the edge
  values alone. The full P-384 sign and ECDH sweeps, the P-521 sweeps, an
  RSA-4096 sign sweep, and the other tests of the list were not run at the
  ports on this tree. At the engine ports `test-engine-ec-p384`,
  `test-engine-ec-p521` and `test-engine-ec-sweep` at P-256 and P-384 ran
  on this tree and pass; `test-engine-ec-sweep` at P-521 and
  `test-engine-rsa-long` did not run.
- Mixed traffic with RSA signs is measured with at most two of the four
  engines held by RSA, because the long queues have a queue cap of 1. A run
  in which RSA signs can take every engine has not been made, nor one at
  3,072 bits. The first RSA sign of each run waited about 150,000 cycles
  beyond its program from fetch to completion, which we take to be the
  dispatch order, but the staging cycle of the RSA jobs was not printed.
- The doorbell-to-completion figure of a constant-time run is one number
  within the run, but it moved by a few cycles between runs of different
  lengths (P-256 sign 50,246 and 50,247, X25519 115,227 and 115,230). The
  operand-read-to-result figure did not move. The cause has not been
  looked for.
- The testbench's READY figure counts from the previous reset release, so it
  overstates the time by about 9 cycles.
- `flr_all_vfs` (`test-top`) resets all 63 VFs in one cycle, but only nine
  of them have a job past the SQ at that moment: signs staged or running
  (VFs 1 and 2), RSA_PUBLIC results unloading with slow write responses (5
  and 6), a sign staging with slow operand reads and one waiting behind it
  (3 and 4), completion writes with slow responses (10 and 11) and a slow
  descriptor read (20). The other 54 VFs have jobs rung on queues with a cap
  of 0. A job of every VF in every stage cannot be placed at once, because
  the block holds 16 jobs and eight contexts. It also reads one descriptor
  and stages one job at a time: in an earlier version of the test a second
  descriptor read and a second staging each waited about 700 cycles behind
  a slow first one, so the test now places one slow fetch and one slow
  staging.
