// Quarter turns of the frame unit's symbol words

// Negation saturates, so -(-512) is +511.
function automatic [SYM_W-1:0] negate;
  input [SYM_W-1:0] value;
  begin
    if (value == {1'b1, {(SYM_W - 1) {1'b0}}}) begin
      negate = {1'b0, {(SYM_W - 1) {1'b1}}};
    end else begin
      negate = ~value + 1'b1;
    end
  end
endfunction

// {Q, I} turned by -pi/2 times turn
function automatic [2*SYM_W-1:0] quarter_turn;
  input [2*SYM_W-1:0] sym;
  input [1:0] turn;
  reg [SYM_W-1:0] sym_i;
  reg [SYM_W-1:0] sym_q;
  begin
    sym_i = sym[SYM_W-1:0];
    sym_q = sym[2*SYM_W-1:SYM_W];
    case (turn)
      2'd0: quarter_turn = sym;
      2'd1: quarter_turn = {negate(sym_i), sym_q};
      2'd2: quarter_turn = {negate(sym_q), negate(sym_i)};
      default: quarter_turn = {sym_i, negate(sym_q)};
    endcase
  end
endfunction
