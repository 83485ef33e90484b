// Leading-one position of an unsigned word, 0 for a word of 0 or 1.
// The including module sets LOG2_IN_W and LOG2_OUT_W ahead of the include.

function automatic [LOG2_OUT_W-1:0] log2_floor;
  input [LOG2_IN_W-1:0] value;
  integer b;
  begin
    log2_floor = {LOG2_OUT_W{1'b0}};
    for (b = 1; b < LOG2_IN_W; b = b + 1) begin
      if (value[b]) begin
        log2_floor = b[LOG2_OUT_W-1:0];
      end
    end
  end
endfunction
