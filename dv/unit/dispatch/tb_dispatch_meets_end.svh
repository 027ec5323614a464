  // RESET MEETS THE END REGISTER
  // end_ready is held low while the end of a job of function 3 sits in the
  // end register and a job of function 4 waits behind it with its end in its
  // context. Each kind of reset then starts: an FLR of function 3, a falling
  // enable of it, a PF FLR and the block reset. end_ready rises in the first
  // cycle of the reset, so an end still offered then would be taken.
  localparam logic [63:0] END_OPERANDS = OPERAND_BASE + 64'h500;
  localparam job_t END_TAG = job_t'(10);
  localparam job_t END_BESIDE = job_t'(11);
  localparam func_t END_FUNC = func_t'(3);
  localparam func_t END_BESIDE_FUNC = func_t'(4);
  localparam int unsigned END_HOLD_CYCLES = 20;
  localparam int unsigned END_LIMIT = 5000;
  localparam int unsigned END_AFTER_CYCLES = 300;  // longer than any end of a waiting context takes

  task automatic end_submit(input job_t tag, input func_t func);
    end_count[tag] = 0;
    put_field(RESULT_BASE + 64 * tag, '0);
    put_field(RESULT_BASE + 64 * tag + 32, '0);
    submit(tag, func, sign_desc(END_OPERANDS, RESULT_BASE + 64 * tag, 1'b0, 0));
  endtask

  task automatic end_expect_done(input job_t tag, input string what);
    logic timed_out;
    wait_end(tag, timed_out);
    check(!timed_out, $sformatf("%s: job %0d never ended", what, tag));
    expect_status(end_status_of[tag], STS_SUCCESS, $sformatf("%s: job %0d", what, tag));
    check(end_count[tag] == 1, $sformatf("%s: job %0d ended %0d times", what, tag, end_count[tag]));
    check(get_field(RESULT_BASE + 64 * tag) == D_VALUE && get_field(RESULT_BASE + 64 * tag + 32) == E_VALUE,
          $sformatf("%s: job %0d result", what, tag));
  endtask

  function automatic logic end_in_context(input job_t tag);
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (u_dispatch.src_end_valid[i] && u_dispatch.src_end_tag[i] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic case_reset_meets_end();
    int cycles;
    longint start;
    begin_case();
    reset_all();
    put_field(END_OPERANDS, E_VALUE);
    put_field(END_OPERANDS + 32, D_VALUE);

    /*verilator unroll_disable*/
    for (int kind = 0; kind < 4; kind++) begin
      string what;
      logic  beside_kept;
      case (kind)
        0: what = "FLR";
        1: what = "falling enable";
        2: what = "PF FLR";
        default: what = "block reset";
      endcase
      beside_kept = (kind < 2);

      // One end in the register, one behind it
      @(negedge clk);
      end_hold = 1'b1;
      end_submit(END_TAG, END_FUNC);
      start = cycle;
      while (!(u_dispatch.out_valid && job.end_tag == END_TAG) && cycle - start < END_LIMIT) @(posedge clk);
      check(u_dispatch.out_valid && job.end_tag == END_TAG, $sformatf("%s: end never reached the end register", what));
      end_submit(END_BESIDE, END_BESIDE_FUNC);
      start = cycle;
      while (!end_in_context(END_BESIDE) && cycle - start < END_LIMIT) @(posedge clk);
      check(end_in_context(END_BESIDE), $sformatf("%s: job behind never offered its end", what));
      wait_cycles(END_HOLD_CYCLES);
      check(job.end_valid && job.end_tag == END_TAG, $sformatf("%s: end not held while end_ready was low", what));

      // The reset, with end_ready raised in its first cycle
      fork
        begin
          wait (fn_dispatch.valid || !rst_n);
          end_hold = 1'b0;
        end
      join_none
      case (kind)
        0: function_reset(END_FUNC, 1'b0, 1'b1, cycles);
        1: function_reset(END_FUNC, 1'b0, 1'b0, cycles);
        2: function_reset(0, 1'b1, 1'b1, cycles);
        default: reset_all();
      endcase
      if (kind < 3) expect_set_ack(what);
      wait fork;

      // Outcome
      if (beside_kept) end_expect_done(END_BESIDE, $sformatf("%s, job of function 4 behind", what));
      wait_cycles(END_AFTER_CYCLES);
      check(end_count[END_TAG] == 0, $sformatf("%s: job in the end register ended %s", what,
                                               end_status_of[END_TAG].name()));
      if (!beside_kept)
        check(end_count[END_BESIDE] == 0, $sformatf("%s: job behind ended %s", what, end_status_of[END_BESIDE].name()));
      check(ends_total == (beside_kept ? 1 : 0), $sformatf("%s: %0d ends after the reset", what, ends_total));
      check(!job.end_valid && (&u_dispatch.ctx_free), $sformatf("%s: an end or a context still held", what));

      // The function runs again
      clear_ends();
      end_submit(END_TAG, END_FUNC);
      end_expect_done(END_TAG, $sformatf("%s, next job of function 3", what));
      clear_ends();
    end
    end_case("dispatch_reset_meets_end");
  endtask

  initial begin
    int turn;
    turn = case_index("reset_meets_end");
    wait (case_turn == turn);
    case_reset_meets_end();
    case_turn = -1;
  end
