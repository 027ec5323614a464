// Shell of msl_addsub for timing on its own, with the command port flat
module msl_addsub_syn
  import msl_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    abort,
    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  as_cmd_t cmd_bits,
    output logic    rel_valid,
    output tag_t    rel_tag,
    output logic    wb_valid,
    output tag_t    wb_tag,
    output logic    flag_valid,
    output logic    flag,

    msl_ram_port_if.client ram,
    msl_fwd_if.addsub      fwd,
    msl_modc_if.addsub     modc,
    msl_digit_if.addsub    digit,

    output logic idle
);

  msl_unit_if #(.cmd_t(as_cmd_t)) cmd_if ();

  assign cmd_if.valid = cmd_valid;
  assign cmd_if.cmd   = cmd_bits;
  assign cmd_ready    = cmd_if.ready;
  assign rel_valid    = cmd_if.rel_valid;
  assign rel_tag      = cmd_if.rel_tag;
  assign wb_valid     = cmd_if.wb_valid;
  assign wb_tag       = cmd_if.wb_tag;
  assign flag_valid   = cmd_if.flag_valid;
  assign flag         = cmd_if.flag;

  msl_addsub u_addsub (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cmd  (cmd_if),
      .ram  (ram),
      .fwd  (fwd),
      .modc (modc),
      .digit(digit),
      .idle (idle)
  );

endmodule
