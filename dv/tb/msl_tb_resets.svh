// FUNCTION RESET SETS
// The end of a set cannot be seen at the ports, so the model takes it as the
// last flr_done of the set. A set of falling enables alone has no flr_done,
// and it is taken as ended once a waiting function gets its flr_done or the
// set's time limit has passed.
class msl_tb_reset_sets;
  localparam int SET_LIMIT = 1000;
  localparam int DONE_LIMIT = 2000;

  // outstanding FLRs of each function, oldest first
  longint request_cycle[64][$];
  int request_set[64][$];  // 0 while the request waits
  bit request_waited[64][$];  // arrived while a set was in service

  int set_count;
  bit serving;
  int serving_set;
  longint serving_start;
  bit [63:0] serving_flr;  // members still without flr_done
  bit [63:0] serving_enable;
  bit [63:0] waiting_flr;
  bit [63:0] waiting_enable;
  longint waiting_since[64];  // first waiting request of each function
  bit overdue_reported[64];
  bit long_set_reported;

  int longest_set;
  int worst_done;
  int done_count[64];
  bit last_arrival_waited;  // of the latest request

  function void clear();
    for (int f = 0; f < 64; f++) begin
      request_cycle[f].delete();
      request_set[f].delete();
      request_waited[f].delete();
      overdue_reported[f] = 0;
    end
    serving = 0;
    serving_flr = 0;
    serving_enable = 0;
    waiting_flr = 0;
    waiting_enable = 0;
    long_set_reported = 0;
  endfunction

  function new();
    clear();
  endfunction

  function bit pending(int f);
    return request_cycle[f].size() > 0;
  endfunction

  function bit in_service(int f);
    return serving && (serving_flr[f] || serving_enable[f]);
  endfunction

  function bit waits(int f);
    return waiting_flr[f] || waiting_enable[f];
  endfunction

  // A function whose request waits is not fetched and begins no completion
  // write from the cycle after the request is sampled, and the same holds
  // for a function whose FLR is in service. The end of a set of falling
  // enables alone is not seen, so such a set is left out.
  function bit holds(int f, longint cycle, int slack);
    if (waits(f) && cycle > waiting_since[f] + slack) return 1;
    if (waiting_flr[0] && cycle > waiting_since[0] + slack) return 1;
    return serving && (serving_flr[f] || serving_flr[0]) && cycle > serving_start + slack;
  endfunction

  // SET START AND END
  function void start_set(longint start, bit [63:0] flr, bit [63:0] fall);
    set_count++;
    serving = 1;
    serving_set = set_count;
    serving_start = start;
    serving_flr = flr;
    serving_enable = fall & ~flr;
    long_set_reported = 0;
    for (int f = 0; f < 64; f++) begin
      if (!flr[f]) continue;
      foreach (request_set[f][i]) if (request_set[f][i] == 0) request_set[f][i] = set_count;
    end
  endfunction

  function void end_set(longint cycle);
    serving = 0;
    serving_enable = 0;
    if (waiting_flr != 0 || waiting_enable != 0) begin
      start_set(cycle + 1, waiting_flr, waiting_enable);
      waiting_flr = 0;
      waiting_enable = 0;
    end
  endfunction

  // REQUESTS
  // Requests driven in one cycle. A falling enable of a function that has an
  // FLR in the same set is served as the FLR.
  function void arrive(longint cycle, bit [63:0] flr, bit [63:0] fall);
    if (flr == 0 && fall == 0) return;
    for (int f = 0; f < 64; f++) begin
      if (!flr[f]) continue;
      last_arrival_waited = serving;
      if (serving && waiting_flr[f]) continue;
      request_cycle[f].push_back(cycle);
      request_set[f].push_back(0);
      request_waited[f].push_back(serving);
    end
    if (serving) begin
      for (int f = 0; f < 64; f++) if ((flr[f] || fall[f]) && !waits(f)) waiting_since[f] = cycle;
      waiting_flr |= flr;
      waiting_enable |= fall;
    end else begin
      start_set(cycle + 1, flr, fall);
    end
  endfunction

  // FLR_DONE
  // Returns the cycle of the request that the pulse ends, or -1. A problem
  // with the pulse is returned in problem.
  function longint done(int f, longint cycle, output string problem);
    longint from;
    problem = "";
    if (request_cycle[f].size() == 0) begin
      problem = "with no reset requested";
      return -1;
    end
    if (request_set[f][0] == 0) begin
      if (serving && serving_flr != 0)
        problem = $sformatf(
            "while its reset waited for the set begun in cycle %0d to end", serving_start
        );
      end_set(cycle);
    end
    from = request_cycle[f].pop_front();
    void'(request_set[f].pop_front());
    void'(request_waited[f].pop_front());
    overdue_reported[f] = 0;
    done_count[f]++;
    if (int'(cycle - from) > worst_done) worst_done = int'(cycle - from);
    if (serving && serving_flr[f]) begin
      bit more = 0;
      foreach (request_set[f][i]) if (request_set[f][i] == serving_set) more = 1;
      if (!more) serving_flr[f] = 0;
      if (serving_flr == 0) begin
        int length = int'(cycle - serving_start);
        if (length > longest_set) longest_set = length;
        if (length > SET_LIMIT && problem == "")
          problem = $sformatf("ends a set that took %0d cycles", length);
        end_set(cycle);
      end
    end
    return from;
  endfunction

  // Every cycle out of reset: a set of falling enables alone ends within its
  // limit, and a request past its limit is reported once.
  function void tick(longint cycle);
    if (serving && serving_flr == 0 && cycle - serving_start > SET_LIMIT) end_set(cycle);
    if (serving && serving_flr != 0 && cycle - serving_start > SET_LIMIT && !long_set_reported) begin
      long_set_reported = 1;
      msl_tb_report::error(
          $sformatf(
          "reset set begun in cycle %0d still in service after %0d cycles", serving_start, SET_LIMIT
          ));
    end
    for (int f = 0; f < 64; f++) begin
      if (request_cycle[f].size() == 0 || overdue_reported[f]) continue;
      if (cycle - request_cycle[f][0] > DONE_LIMIT) begin
        overdue_reported[f] = 1;
        msl_tb_report::error($sformatf(
                             "no flr_done[%0d] within %0d cycles of its request in cycle %0d",
                             f,
                             DONE_LIMIT,
                             request_cycle[f][0]
                             ));
      end
    end
  endfunction
endclass
