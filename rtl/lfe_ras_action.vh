// Return-stack action of a block's exit kind; included inside every module that needs it.
function [`LFE_RAS_OP_W-1:0] ras_action;
  input [`LFE_XFER_W-1:0] kind;
  begin
    case (kind)
      `LFE_XFER_CALL, `LFE_XFER_ICALL: ras_action = `LFE_RAS_PUSH;
      `LFE_XFER_RET: ras_action = `LFE_RAS_POP;
      `LFE_XFER_CORET: ras_action = `LFE_RAS_POP_PUSH;
      default: ras_action = `LFE_RAS_NONE;
    endcase
  end
endfunction
