// Two history bits of a taken transfer, from its end E[4:1] and target T[4:1]; included
// inside every module that forms history bits.
function [`LFE_GHIST_BITS-1:0] hist_hash;
  input [3:0] end_half;
  input [3:0] target_half;
  begin
    hist_hash = end_half[1:0] ^ end_half[3:2] ^ target_half[1:0] ^ target_half[3:2];
  end
endfunction
