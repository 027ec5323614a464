// Host memory and operand values of the dispatcher bench
package tb_dispatch_pkg;

  typedef logic [4095:0] big_t;

  // Class methods are compiled once, where a module task would be inlined
  // into every case that calls it.
  class tb_memory;
    logic [7:0] bytes[logic [63:0]];

    function logic [7:0] read(input logic [63:0] addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function void put_value(input logic [63:0] addr, input big_t value, input int count);
      for (int i = 0; i < count; i++) bytes[addr+i] = value[8*(count-1-i)+:8];
    endfunction

    function void put_little(input logic [63:0] addr, input big_t value, input int count);
      for (int i = 0; i < count; i++) bytes[addr+i] = value[8*i+:8];
    endfunction

    function big_t get_value(input logic [63:0] addr, input int count);
      big_t value;
      value = '0;
      for (int i = 0; i < count; i++) value[8*(count-1-i)+:8] = read(addr + i);
      return value;
    endfunction

    function big_t get_little(input logic [63:0] addr, input int count);
      big_t value;
      value = '0;
      for (int i = 0; i < count; i++) value[8*i+:8] = read(addr + i);
      return value;
    endfunction

    function void fill(input logic [63:0] addr, input int count, input logic [7:0] value);
      for (int i = 0; i < count; i++) bytes[addr+i] = value;
    endfunction
  endclass

  // Failures of the case in progress, kept in a class for the same reason
  class tb_verdict;
    int failures;
    string reason;

    function void check(input logic ok, input string what);
      if (!ok && failures == 0) reason = what;
      if (!ok) failures++;
    endfunction

    function void clear();
      failures = 0;
      reason = "";
    endfunction
  endclass

  // Words base .. base + count - 1 of a context snapshot
  function automatic big_t snap_value(input logic [63:0] snap[1024], input int base,
                                      input int count);
    /*verilator no_inline_task*/
    big_t value;
    value = '0;
    for (int k = 0; k < count; k++) value[64*k+:64] = snap[base+k];
    return value;
  endfunction

  // Empty when value sits at base, least significant word first, with zero
  // words above it up to span
  function automatic string staged_error(input logic [63:0] snap[1024], input int base,
                                         input big_t value, input int words, input int span,
                                         input string what);
    /*verilator no_inline_task*/
    big_t got;
    got = snap_value(snap, base, words);
    if (got != value) return $sformatf("%s: staged %h, expected %h", what, got, value);
    if (snap_value(snap, base + words, span - words) != '0)
      return $sformatf("%s: words above it not zero", what);
    return "";
  endfunction

  // Values the model engine leaves after an RSA KEY_LOAD. Word w of value
  // k: n' of p, q and N (k = 0 to 2, one word each), then R^2 mod N, R^2 mod
  // p and R^2 mod q (k = 3 to 5).
  function automatic logic [63:0] load_word(input int k, input int w);
    return {8'hA0 + 8'(k), 8'h5E, 16'(w), 32'h600D_F00D ^ 32'(k * 7919 + w * 13)};
  endfunction

endpackage
