// Folded-history step, included inside every module that updates folded histories.
// One history bit enters a fold of width bits whose history is LENGTH bits long: the fold
// rotates left by one, the new bit enters at bit 0 and the bit leaving the history is
// removed at LENGTH mod width (out_pos).
function [`LFE_FOLD_IDX_W-1:0] fold_bit;
  input [`LFE_FOLD_IDX_W-1:0] value;
  input [3:0] width;
  input [3:0] out_pos;
  input bit_in;
  input bit_out;
  integer i;
  begin
    fold_bit = {`LFE_FOLD_IDX_W{1'b0}};
    for (i = 1; i < `LFE_FOLD_IDX_W; i = i + 1) begin
      if (i < width) fold_bit[i] = value[i-1];
    end
    fold_bit[0] = value[width-4'd1] ^ bit_in;
    fold_bit[out_pos] = fold_bit[out_pos] ^ bit_out;
  end
endfunction
