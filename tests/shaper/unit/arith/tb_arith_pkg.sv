// tb_arith_pkg: seeded random source and operand functions shared by the arithmetic unit bench.
package tb_arith_pkg;

  // xorshift64: a fixed-seed generator of the bench's own (randomize() is too slow for 1e5 draws).
  function automatic longint unsigned next_random(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // A signed operand of the given width: one draw in eight is a range end or a value next to zero,
  // where Booth recoding and the sign handling have their corner cases.
  function automatic logic signed [127:0] random_operand(ref longint unsigned state,
                                                         input int width);
    logic signed     [127:0] operand_min;
    logic signed     [127:0] operand_max;
    longint unsigned         draw;
    operand_min = -(128'sd1 <<< (width - 1));
    operand_max = (128'sd1 <<< (width - 1)) - 1;
    draw = next_random(state);
    if (draw[2:0] == 3'd0) begin
      case (draw[6:4])
        3'd0: return operand_min;
        3'd1: return operand_max;
        3'd2: return operand_min + 1;
        3'd3: return -128'sd1;
        3'd4: return 128'sd0;
        3'd5: return 128'sd1;
        3'd6: return operand_max - 1;
        default: return -128'sd2;
      endcase
    end
    return sign_extend({64'd0, next_random(state)}, width);
  endfunction

  // Sign-extends the low width bits of value.
  function automatic logic signed [127:0] sign_extend(input logic [127:0] value, input int width);
    logic [127:0] mask;
    mask = (128'd1 << width) - 1;
    value &= mask;
    if (value[width-1]) value |= ~mask;
    return value;
  endfunction

endpackage
