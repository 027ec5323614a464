// WIDE NUMBERS
// Every operand of every size fits 4,096 bits. The reference calls take
// 512-byte big-endian arrays, which OpenSSL reads with their leading zeros.
localparam int NUM_BYTES = 512;

typedef bit [4095:0] num_t;
typedef byte unsigned num_bytes_t[NUM_BYTES];
typedef byte unsigned x25519_bytes_t[32];
typedef bit [7:0] byte_queue_t[$];

localparam int CURVE_P256 = 0;
localparam int CURVE_P384 = 1;
localparam int CURVE_P521 = 2;

function automatic void num_to_bytes(input num_t value, output num_bytes_t bytes);
  for (int i = 0; i < NUM_BYTES; i++) bytes[i] = value[8*(NUM_BYTES-1-i)+:8];
endfunction

function automatic num_t num_from_bytes(input num_bytes_t bytes);
  num_t value;
  for (int i = 0; i < NUM_BYTES; i++) value[8*(NUM_BYTES-1-i)+:8] = bytes[i];
  return value;
endfunction

// Appends the low bytes of a value, most significant first
function automatic void put_be(ref byte_queue_t bytes, input num_t value, input int length);
  for (int i = length - 1; i >= 0; i--) bytes.push_back(value[8*i+:8]);
endfunction

function automatic num_t get_be(input byte_queue_t bytes, input int offset, input int length);
  num_t value = '0;
  for (int i = 0; i < length; i++) value[8*(length-1-i)+:8] = bytes[offset+i];
  return value;
endfunction

function automatic int num_bits(input num_t value);
  for (int i = 4095; i >= 0; i--) if (value[i]) return i + 1;
  return 0;
endfunction

// MODULAR ARITHMETIC
function automatic num_t ref_mod_exp(input num_t a, input num_t p, input num_t m);
  num_bytes_t a_bytes, p_bytes, m_bytes, r_bytes;
  num_to_bytes(a, a_bytes);
  num_to_bytes(p, p_bytes);
  num_to_bytes(m, m_bytes);
  if (msl_ossl_pkg::msl_bn_mod_exp(r_bytes, a_bytes, p_bytes, m_bytes) != 0)
    msl_tb_report::error("reference mod_exp failed");
  return num_from_bytes(r_bytes);
endfunction

function automatic num_t ref_mod_mul(input num_t a, input num_t b, input num_t m);
  num_bytes_t a_bytes, b_bytes, m_bytes, r_bytes;
  num_to_bytes(a, a_bytes);
  num_to_bytes(b, b_bytes);
  num_to_bytes(m, m_bytes);
  if (msl_ossl_pkg::msl_bn_mod_mul(r_bytes, a_bytes, b_bytes, m_bytes) != 0)
    msl_tb_report::error("reference mod_mul failed");
  return num_from_bytes(r_bytes);
endfunction

function automatic num_t ref_mod_sub(input num_t a, input num_t b, input num_t m);
  num_bytes_t a_bytes, b_bytes, m_bytes, r_bytes;
  num_to_bytes(a, a_bytes);
  num_to_bytes(b, b_bytes);
  num_to_bytes(m, m_bytes);
  if (msl_ossl_pkg::msl_bn_mod_sub(r_bytes, a_bytes, b_bytes, m_bytes) != 0)
    msl_tb_report::error("reference mod_sub failed");
  return num_from_bytes(r_bytes);
endfunction

function automatic num_t ref_mod(input num_t a, input num_t m);
  num_bytes_t a_bytes, m_bytes, r_bytes;
  num_to_bytes(a, a_bytes);
  num_to_bytes(m, m_bytes);
  if (msl_ossl_pkg::msl_bn_mod(r_bytes, a_bytes, m_bytes) != 0)
    msl_tb_report::error("reference mod failed");
  return num_from_bytes(r_bytes);
endfunction

// ELLIPTIC CURVES
function automatic num_t ec_order(int curve);
  num_bytes_t n_bytes;
  if (msl_ossl_pkg::msl_ec_order(curve, n_bytes) != 0)
    msl_tb_report::error($sformatf("no order of curve %0d", curve));
  return num_from_bytes(n_bytes);
endfunction

function automatic num_t ec_prime(int curve);
  num_bytes_t p_bytes;
  if (msl_ossl_pkg::msl_ec_prime(curve, p_bytes) != 0)
    msl_tb_report::error($sformatf("no prime of curve %0d", curve));
  return num_from_bytes(p_bytes);
endfunction

function automatic int ec_pubkey(input int curve, input num_t d, output num_t qx, output num_t qy);
  num_bytes_t d_bytes, x_bytes, y_bytes;
  int status;
  num_to_bytes(d, d_bytes);
  status = msl_ossl_pkg::msl_ec_pubkey(curve, d_bytes, x_bytes, y_bytes);
  qx = num_from_bytes(x_bytes);
  qy = num_from_bytes(y_bytes);
  return status;
endfunction

function automatic int ec_point_mul(input int curve, input num_t d, input num_t px, input num_t py,
                                    output num_t rx, output num_t ry);
  num_bytes_t d_bytes, px_bytes, py_bytes, x_bytes, y_bytes;
  int status;
  num_to_bytes(d, d_bytes);
  num_to_bytes(px, px_bytes);
  num_to_bytes(py, py_bytes);
  status = msl_ec_point_mul(curve, d_bytes, px_bytes, py_bytes, x_bytes, y_bytes);
  rx = num_from_bytes(x_bytes);
  ry = num_from_bytes(y_bytes);
  return status;
endfunction

function automatic int ec_sign(input int curve, input num_t d, input num_t e, input num_t k,
                               output num_t r, output num_t s);
  num_bytes_t d_bytes, e_bytes, k_bytes, r_bytes, s_bytes;
  int status;
  num_to_bytes(d, d_bytes);
  num_to_bytes(e, e_bytes);
  num_to_bytes(k, k_bytes);
  status = msl_ossl_pkg::msl_ec_sign(curve, d_bytes, e_bytes, k_bytes, r_bytes, s_bytes);
  r = num_from_bytes(r_bytes);
  s = num_from_bytes(s_bytes);
  return status;
endfunction

function automatic int ec_verify(input int curve, input num_t qx, input num_t qy, input num_t e,
                                 input num_t r, input num_t s);
  num_bytes_t x_bytes, y_bytes, e_bytes, r_bytes, s_bytes;
  num_to_bytes(qx, x_bytes);
  num_to_bytes(qy, y_bytes);
  num_to_bytes(e, e_bytes);
  num_to_bytes(r, r_bytes);
  num_to_bytes(s, s_bytes);
  return msl_ossl_pkg::msl_ec_verify(curve, x_bytes, y_bytes, e_bytes, r_bytes, s_bytes);
endfunction

// Nonce from the seed words of a curve (5, 7 or 10 words, w0 first)
function automatic int ec_nonce(input int curve, input bit [63:0] words[$], output num_t k);
  num_bytes_t k_bytes;
  int status = -1;
  case (curve)
    CURVE_P256: begin
      longint unsigned seed[5];
      foreach (seed[i]) seed[i] = words[i];
      status = msl_ossl_pkg::msl_ec_nonce(curve, seed, k_bytes);
    end
    CURVE_P384: begin
      longint unsigned seed[7];
      foreach (seed[i]) seed[i] = words[i];
      status = msl_ossl_pkg::msl_ec_nonce(curve, seed, k_bytes);
    end
    CURVE_P521: begin
      longint unsigned seed[10];
      foreach (seed[i]) seed[i] = words[i];
      status = msl_ossl_pkg::msl_ec_nonce(curve, seed, k_bytes);
    end
    default: k_bytes = '{default: 0};
  endcase
  k = num_from_bytes(k_bytes);
  return status;
endfunction

function automatic int ec_seed_words(int curve);
  case (curve)
    CURVE_P256: return 5;
    CURVE_P384: return 7;
    default: return 10;
  endcase
endfunction

// X25519 on RFC 7748 byte strings, returns 1 for an all-zero output
function automatic int x25519(input byte_queue_t k, input byte_queue_t u, output byte_queue_t out);
  x25519_bytes_t k_bytes, u_bytes, out_bytes;
  int status;
  foreach (k_bytes[i]) begin
    k_bytes[i] = k[i];
    u_bytes[i] = u[i];
  end
  status = msl_ossl_pkg::msl_x25519(out_bytes, k_bytes, u_bytes);
  out.delete();
  foreach (out_bytes[i]) out.push_back(out_bytes[i]);
  return status;
endfunction

// RSA TEST KEYS
// Keys are read from the case file by name. The CRT signature is recombined
// here from the reference products.
localparam string RSA_KEY_FILE = "dv/tests/cases/rsa_top_keys.txt";

class msl_tb_rsa_key;
  string name;
  bit [7:0] size;
  num_t n;
  bit [31:0] e;
  num_t p;
  num_t q;
  num_t dp;
  num_t dq;
  num_t qinv;

  function int field_bytes();
    case (size)
      8'd4: return 256;
      8'd5: return 384;
      default: return 512;
    endcase
  endfunction

  // N, e, p, q, d_p, d_q and q_inv as the KEY_LOAD input buffer
  function byte_queue_t load_bytes();
    byte_queue_t bytes;
    int half = field_bytes() / 2;
    put_be(bytes, n, field_bytes());
    put_be(bytes, num_t'(e), 4);
    put_be(bytes, p, half);
    put_be(bytes, q, half);
    put_be(bytes, dp, half);
    put_be(bytes, dq, half);
    put_be(bytes, qinv, half);
    return bytes;
  endfunction

  function num_t sign(num_t m);
    num_t sp = ref_mod_exp(m, dp, p);
    num_t sq = ref_mod_exp(m, dq, q);
    num_t h = ref_mod_mul(ref_mod_sub(sp, sq, p), qinv, p);
    return sq + ref_mod_mul(q, h, n);
  endfunction

  function bit read(string key_name);
    int fd = $fopen(RSA_KEY_FILE, "r");
    string line;
    string field;
    num_t value;
    int found = 0;
    name = key_name;
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %h", field, value) != 2) begin
        $fclose(fd);
        return 0;
      end
      if (field == {key_name, "_size"}) size = value[7:0];
      else if (field == {key_name, "_n"}) n = value;
      else if (field == {key_name, "_e"}) e = value[31:0];
      else if (field == {key_name, "_p"}) p = value;
      else if (field == {key_name, "_q"}) q = value;
      else if (field == {key_name, "_dp"}) dp = value;
      else if (field == {key_name, "_dq"}) dq = value;
      else if (field == {key_name, "_qinv"}) qinv = value;
      else continue;
      found++;
    end
    $fclose(fd);
    return found == 8;
  endfunction
endclass
