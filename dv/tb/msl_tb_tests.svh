// TESTS
class msl_tb_tests extends msl_tb_env;
  bit [255:0] key_pool[$];

  function new(virtual msl_tb_if vif);
    super.new(vif);
  endfunction

  virtual task body();
    case (test_name)
      "regs": t_regs();
      "first_access": t_first_access();
      "decode": t_decode();
      "rings": t_rings();
      "desc_error": t_desc_error();
      "cpl_error": t_cpl_error();
      "disable_rebind": t_disable_rebind();
      "flr": t_flr();
      "reset": t_reset();
      "backpressure": t_backpressure();
      "keyslot": t_keyslot();
      "sign": t_sign();
      "ctime": t_ctime();
      "random": t_random();
      "scaling": t_scaling();
      "flr_stages": t_flr_stages();
      "tamper_stages": t_tamper_stages();
      "flr_all_vfs": t_flr_all_vfs();
      "flr_stagger": t_flr_stagger();
      "flr_meet": t_flr_meet();
      "reset_alone": t_reset_alone();
      "smoke": t_smoke();
      "rsa_public": t_rsa_public();
      "rsa_sign": t_rsa_sign();
      "rsa_pq": t_rsa_pq();
      "rsa_short": t_rsa_short();
      "rsa_fault": t_rsa_fault();
      "key_access": t_key_access();
      "ec_verify": t_ec_verify();
      "ecdh": t_ecdh();
      "keygen": t_keygen();
      "sign_curves": t_sign_curves();
      "x25519": t_x25519();
      "x25519_all": begin
        x25519_all = 1;
        t_x25519();
      end
      "curves": t_curves();
      "ct_sign_p384": t_ct_ec(1, CURVE_P384);
      "ct_sign_p521": t_ct_ec(1, CURVE_P521);
      "ct_keygen": t_ct_ec(3, CURVE_P256);
      "ct_keygen_p384": t_ct_ec(3, CURVE_P384);
      "ct_keygen_p521": t_ct_ec(3, CURVE_P521);
      "ct_ecdh": t_ct_ec(4, CURVE_P256);
      "ct_ecdh_p384": t_ct_ec(4, CURVE_P384);
      "ct_ecdh_p521": t_ct_ec(4, CURVE_P521);
      "ct_x25519": t_ct_x25519();
      "ct_rsa_public": t_ct_rsa_public(8'd4);
      "ct_rsa_public_3072": t_ct_rsa_public(8'd5);
      "ct_rsa_public_4096": t_ct_rsa_public(8'd6);
      "ct_rsa_sign": t_ct_rsa_sign();
      "cross_page": t_cross_page();
      "long_beside": t_long_beside();
      "fault_ec": t_fault_ec();
      "fault_x25519": t_fault_x25519();
      "fault_rsa": t_fault_rsa();
      "undefined_pairs": t_undefined_pairs();
      "meet_enable_rise": t_meet_enable_rise();
      "meet_disable_cpl": t_meet_disable_cpl();
      "meet_disable_tamper": t_meet_disable_tamper();
      "meet_cpl_kept_flr": t_meet_cpl_kept_flr();
      "meet_key_load": t_meet_key_load();
      "longest_set": t_longest_set();
      "cfg_ignored_idle": t_cfg_ignored_idle();
      "reset_valid_held": t_reset_valid_held();
      "result_error": t_result_error();
      "rsa_public_modulus": t_rsa_public_modulus();
      "tamper_sweep": t_tamper_sweep();
      "flr_sets_behind": t_flr_sets_behind();
      "meet_doorbell_fetch": t_meet_doorbell_fetch();
      "meet_flr_cpl": t_meet_flr_cpl();
      "meet_tamper_desc_error": t_meet_tamper_desc_error();
      "meet_cfg_busy": t_meet_cfg_busy();
      "meet_pf_flr_disable": t_meet_pf_flr_disable();
      "reset_doorbell_early": t_reset_doorbell_early();
      "meet_zeroize_slot_job": t_meet_zeroize_slot_job();
      "meet_flr_key_load": t_meet_flr_key_load();
      "meet_flr_fetch_decode": t_meet_flr_fetch_decode();
      "cpl_error_status": t_cpl_error_status();
      "tamper_decode": t_tamper_decode();
      default: msl_tb_report::error($sformatf("unknown test '%s'", test_name));
    endcase
  endtask

  // HELPERS
  // A descriptor of an opcode and size pair that passes decode and ends
  // NOT_SUPPORTED, so it exercises the rings without an engine.
  function msl_pkg::desc_t unsupported_desc(int f, bit [31:0] tag);
    bit [7:0] ops[$] = '{8'h02, 8'h03, 8'h04, 8'h05, 8'h07, 8'h01, 8'h08};
    bit [7:0] op = ops[rng.range(0, ops.size()-1)];
    bit [7:0] size;
    case (op)
      8'h05:   size = 8'h03;
      8'h07:   size = 8'(rng.range(4, 6));
      8'h01:   size = 8'(rng.range(1, 2));
      8'h08:   size = 8'(rng.range(1, 6));
      default: size = 8'(rng.range(0, 2));
    endcase
    return make_desc(
        op,
        size,
        0,
        0,
        tag,
        host.alloc(
            f, 64
        ),
        int'(rng.range(
            0, 600
        )),
        host.alloc(
            f, 64
        ),
        int'(rng.range(
            0, 600))
    );
  endfunction

  // A descriptor that fails decode with a random status
  function msl_pkg::desc_t decode_error_desc(int f, bit [31:0] tag);
    msl_pkg::desc_t desc = make_desc(
        8'h01, 8'h00, 0, 0, tag, host.alloc(f, 64), 64, host.alloc(f, 64), 64
    );
    case (rng.range(
        0, 5
    ))
      0: desc.opcode = 8'(rng.range(9, 255));
      1: desc.flags_rsvd = 7'(rng.range(1, 127));
      2: desc.reserved_hi[8*rng.range(0, 23)+:8] = 8'(rng.range(1, 255));
      3: desc.size = 8'(rng.range(3, 255));
      4: desc.in_len = 32'(rng.range(0, 63));
      default: desc.out_len = 32'(rng.range(65, 4096));
    endcase
    return desc;
  endfunction

  function msl_tb_job control_job(int q, int f);
    msl_pkg::desc_t desc = rng.chance(
        50
    ) ? unsupported_desc(
        f, 32'(rng.next())
    ) : decode_error_desc(
        f, 32'(rng.next())
    );
    return host.plain_job(q, desc);
  endfunction

  // P-256 sign job with an inline key or a slot key, operands written to host
  // memory and the expectation set from the model
  function msl_tb_job sign_job(int q, bit [255:0] d, bit [255:0] e, int slot = -1,
                               int in_cross = -1, int out_cross = -1);
    int f = sb.qs[q].func;
    bit inline_key = (slot < 0);
    int in_len = inline_key ? 64 : 32;
    bit [63:0] in_addr = host.alloc(f, in_len, in_cross);
    bit [63:0] out_addr = host.alloc(f, 64, out_cross);
    msl_tb_job job = new();
    bit [7:0] status;
    job.desc = make_desc(
        8'h01,
        8'h00,
        !inline_key,
        inline_key ? 0 : slot,
        32'(rng.next()),
        in_addr,
        in_len,
        out_addr,
        64
    );
    job.is_sign = 1;
    job.e = e;
    job.d = inline_key ? d : model.slot_key[slot];
    mem.poke_be(in_addr, e, 32);
    if (inline_key) mem.poke_be(in_addr + 64'd32, d, 32);
    mem.fill(out_addr, 64, 8'h00);
    if (job.d != 0 && job.d < P256_N) void'(msl_ossl_pkg::p256_pubkey(job.d, job.qx, job.qy));
    status = model.decode(job.desc, f);
    if (status == 8'h00) status = msl_tb_model::staging(d, inline_key);
    job.allowed.push_back(status);
    if (inline_key) sb.add_secret(d);
    return job;
  endfunction

  function bit [255:0] random_key();
    bit [255:0] d;
    do d = rng.wide256(); while (d == 0 || d >= P256_N);
    return d;
  endfunction

  task read_status(int q, output bit [31:0] value);
    host.read(qreg_addr(sb.qs[q].func, q, REG_STATUS), value);
  endtask

  // Completion-free jobs left in a queue after the test gives up on them
  function void forget_unfetched(int q);
    foreach (sb.qs[q].jobs[i]) begin
      if (!sb.qs[q].jobs[i].fetched) begin
        sb.qs[q].jobs[i].cpl_rule = msl_tb_job::CPL_FORBIDDEN;
        sb.qs[q].jobs[i].dropped  = 1;
      end
    end
  endfunction

  // Requests of a function issued after a given cycle
  function int requests_after(int f, longint from);
    int count = 0;
    foreach (mem.log[i]) if (mem.log[i].user == f && mem.log[i].accept_cycle > from) count++;
    return count;
  endfunction

  // KEY_LOAD from a PF queue, waiting for its completion
  task key_load(int q, int slot, bit [255:0] d, bit [63:0] owner, bit [7:0] expected,
                bit wait_done = 1);
    msl_tb_job job = new();
    bit [63:0] in_addr = host.alloc(0, 32);
    msl_tb_job jobs[$];
    job.desc = make_desc(8'h08, 8'h00, 0, slot, 32'(rng.next()), in_addr, 32, 64'h0, 0);
    job.desc.owner_mask = owner;
    job.allowed.push_back(expected);
    mem.poke_be(in_addr, d, 32);
    sb.add_secret(d);
    if (model.decode(job.desc, 0) == 8'h00 && expected == 8'h00) model.load_reserved(slot, owner);
    host.submit(q, job);
    if (!wait_done) return;
    jobs.push_back(job);
    host.wait_jobs(jobs, 200_000, "KEY_LOAD");
    if (expected == 8'h00) model.load_done(slot, d, job.status == 8'h00);
  endtask

  // KEY_TYPE of a LOADING slot is not defined, so it is not compared.
  task expect_slot(int slot, bit [15:0] low, string what);
    bit [31:0] mask = low[1] ? 32'h0000_0003 : 32'h0000_00F3;
    host.expect_reg(reg_addr(0, REG_SLOT_STATUS + 4 * slot), 32'(low), mask, $sformatf(
                    "SLOT_STATUS[%0d] %s", slot, what));
  endtask

  task slot_generation(int slot, output bit [15:0] generation);
    bit [31:0] value;
    host.read(reg_addr(0, REG_SLOT_STATUS + 4 * slot), value);
    generation = value[31:16];
  endtask

  task wait_key_idle(output int taken);
    bit [31:0] value;
    longint start = cycle;
    do host.read(reg_addr(0, REG_KEY_BUSY), value); while (value[0] && cycle - start < 5000);
    taken = int'(cycle - start);
    if (value[0]) msl_tb_report::error("KEY_BUSY stuck");
  endtask

  `include "msl_tb_tests_control.svh"
  `include "msl_tb_tests_keys.svh"
  `include "msl_tb_tests_stages.svh"
  `include "msl_tb_tests_flr.svh"
  `include "msl_tb_tests_smoke.svh"
  `include "msl_tb_tests_ops.svh"
  `include "msl_tb_tests_ct.svh"
  `include "msl_tb_tests_review.svh"
  `include "msl_tb_tests_fault.svh"
  `include "msl_tb_tests_meets.svh"
  `include "msl_tb_tests_ports.svh"
  `include "msl_tb_tests_meets_more.svh"
  `include "msl_tb_tests_tamper_decode.svh"
endclass
