function automatic logic uops_marked(input logic [UOPS*TCU_W-1:0] uops);
  uops_marked = 1'b0;
  for (int i = 0; i < UOPS; i++) if (uops[i*TCU_W+MARK_TCU]) uops_marked = 1'b1;
endfunction

function automatic logic srcs_record(input logic [SRCS_W-1:0] srcs,
                                     input logic [`LFE_IC_SET_W-1:0] set,
                                     input logic [`LFE_IC_WAY_W-1:0] way);
  srcs_record = 1'b0;
  for (int i = 0; i < SRCS; i++) begin
    if (srcs[i*SRC_W] && srcs[i*SRC_W+1+:`LFE_IC_SET_W] == set &&
        srcs[i*SRC_W+1+`LFE_IC_SET_W+:`LFE_IC_WAY_W] == way)
      srcs_record = 1'b1;
  end
endfunction
