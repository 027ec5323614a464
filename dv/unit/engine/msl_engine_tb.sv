// One engine shared by the sign, NIST-curve, X25519 and RSA benches, picked with +bench=
module msl_engine_tb;
  localparam int WORD_BITS = 64;
  localparam int LANES = 8;

  typedef enum logic [2:0] {
    BENCH_NONE,
    BENCH_SIGN,
    BENCH_EC,
    BENCH_X25519,
    BENCH_RSA
  } bench_e;

  logic   clk;
  logic   rst_n;
  bench_e bench;

  msl_eng_if #(.WORD_BITS(WORD_BITS)) eng ();

  msl_engine #(
      .WORD_BITS(WORD_BITS),
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng)
  );

  // 400 MHz
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // BENCH SELECT
  initial begin
    string name;
    bench = BENCH_NONE;
    if (!$value$plusargs("bench=%s", name)) name = "";
    case (name)
      "sign":   bench = BENCH_SIGN;
      "ec":     bench = BENCH_EC;
      "x25519": bench = BENCH_X25519;
      "rsa":    bench = BENCH_RSA;
      default:  $fatal(1, "+bench= must name sign, ec, x25519 or rsa, not '%s'", name);
    endcase
  end

  // BENCHES
  // Only the selected bench drives the engine. Each one finds the engine's internal
  // signals it watches through the upward name dut.
  logic sign_rst_n;
  logic ec_rst_n;
  logic x25519_rst_n;
  logic rsa_rst_n;

  msl_engine_sign_tb u_sign (
      .clk  (clk),
      .rst_n(sign_rst_n),
      .eng  (eng)
  );

  msl_engine_ec_tb u_ec (
      .clk  (clk),
      .rst_n(ec_rst_n),
      .eng  (eng)
  );

  msl_engine_x25519_tb u_x25519 (
      .clk  (clk),
      .rst_n(x25519_rst_n),
      .eng  (eng)
  );

  msl_engine_rsa_tb u_rsa (
      .clk  (clk),
      .rst_n(rsa_rst_n),
      .eng  (eng)
  );

  always_comb begin
    case (bench)
      BENCH_SIGN:   rst_n = sign_rst_n;
      BENCH_EC:     rst_n = ec_rst_n;
      BENCH_X25519: rst_n = x25519_rst_n;
      BENCH_RSA:    rst_n = rsa_rst_n;
      default:      rst_n = 1'b0;
    endcase
  end
endmodule
