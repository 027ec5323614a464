// Word-serial range check of one field, most significant word first
module msl_dispatch_range
  import msl_dispatch_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          word_valid,
    input  logic          first,
    input  range_e        range,
    input  logic   [63:0] word,
    input  logic   [63:0] bound_word,
    output logic          fail
);

  logic decided;
  logic less;
  logic nonzero;
  logic now_decided;
  logic now_less;
  logic now_nonzero;
  logic differs;
  logic top_nonzero;
  logic now_top_nonzero;

  // The first unequal word decides the compare, later words only add to the
  // nonzero flag. Every word takes one cycle whatever its value.
  assign differs = (word != bound_word);
  assign now_decided = (!first && decided) || differs;
  assign now_less = (!first && decided) ? less : (word < bound_word);
  assign now_nonzero = (!first && nonzero) || (word != '0);
  assign now_top_nonzero = first ? (word != '0) : top_nonzero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided     <= 1'b0;
      less        <= 1'b0;
      nonzero     <= 1'b0;
      top_nonzero <= 1'b0;
    end else if (word_valid) begin
      decided     <= now_decided;
      less        <= now_less;
      nonzero     <= now_nonzero;
      top_nonzero <= now_top_nonzero;
    end
  end

  // Valid with the last word of the field
  always_comb begin
    case (range)
      RANGE_ORDER:                fail = !(now_decided && now_less && now_nonzero);
      RANGE_PRIME, RANGE_MODULUS: fail = !(now_decided && now_less);
      RANGE_EXPONENT:             fail = !(word[0] && (word[63:1] != '0));
      RANGE_ODD_TOP:              fail = !(word[0] && now_top_nonzero);
      default:                    fail = 1'b0;
    endcase
  end

endmodule
