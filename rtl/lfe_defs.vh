// Shared widths, field layouts and encodings of the fetch unit.
`ifndef LFE_DEFS_VH
`define LFE_DEFS_VH

// ARCHITECTURAL WIDTHS
`define LFE_XLEN            64
`define LFE_VA_W            64
`define LFE_PA_W            48
`define LFE_PPN_W           44      // satp.PPN and PTE.PPN
`define LFE_VPN_W           36      // Sv48 VPN[3:0]
`define LFE_ASID_W          16
`define LFE_PRIV_W          2
`define LFE_SATP_MODE_W     4
`define LFE_HART_ID_W       16
`define LFE_INSTR_W         32

// privilege levels
`define LFE_PRIV_U          2'd0
`define LFE_PRIV_S          2'd1
`define LFE_PRIV_M          2'd3

// satp.MODE
`define LFE_SATP_BARE       4'd0
`define LFE_SATP_SV39       4'd8
`define LFE_SATP_SV48       4'd9

// satp fields
`define LFE_SATP_PPN_LSB    0
`define LFE_SATP_ASID_LSB   44
`define LFE_SATP_MODE_LSB   60

// FETCH GEOMETRY
`define LFE_LANES           8       // micro-ops per cycle at rename
`define LFE_WIN_BYTES       32      // fetch window
`define LFE_WIN_OFF_W       5
`define LFE_WIN_HALVES      16      // halfwords per window
`define LFE_HOFF_W          5       // block end in halfwords, 1..17
`define LFE_HOFF_STRADDLE   5'd17   // last instruction ends 2 bytes into the next window
`define LFE_HOFF_WIN_END    5'd16
`define LFE_SLOT_W          4       // instruction position inside a block, 0..15
`define LFE_MAX_BLOCK_INSNS 16

// FTQ
`define LFE_FTQ_DEPTH       48
`define LFE_FTQ_IDX_W       6
`define LFE_FTQ_PTR_W       7       // index plus wrap phase

// micro-op queue
`define LFE_UOPQ_DEPTH      48
`define LFE_UOPQ_CNT_W      6
`define LFE_UOPQ_IN         16      // micro-ops written per cycle, two trace blocks

// REDIRECT KINDS
`define LFE_RDR_KIND_W      2
`define LFE_RDR_BRANCH      2'd0    // slot kept with its resolved outcome
`define LFE_RDR_AFTER       2'd1    // slot kept, restart at the given PC
`define LFE_RDR_AT          2'd2    // slot and everything younger squashed

// TRANSFER KINDS
`define LFE_XFER_W          3
`define LFE_XFER_NONE       3'd0
`define LFE_XFER_COND       3'd1    // conditional branch
`define LFE_XFER_JAL        3'd2    // jal, rd not a link register
`define LFE_XFER_CALL       3'd3    // jal, rd a link register
`define LFE_XFER_JALR       3'd4    // jalr, no return-stack action
`define LFE_XFER_ICALL      3'd5    // jalr, push
`define LFE_XFER_RET        3'd6    // jalr, pop
`define LFE_XFER_CORET      3'd7    // jalr, pop then push

// FETCH EXCEPTIONS
`define LFE_EXC_W           2
`define LFE_EXC_NONE        2'd0
`define LFE_EXC_ACCESS      2'd1    // instruction access fault
`define LFE_EXC_PAGE        2'd2    // instruction page fault
`define LFE_EXC_ILLEGAL     2'd3    // illegal instruction

// page walker response status
`define LFE_PTW_ST_W        2
`define LFE_PTW_OK          2'd0
`define LFE_PTW_PAGE_FAULT  2'd1
`define LFE_PTW_ACCESS_FAULT 2'd2

// leaf levels
`define LFE_LVL_W           2
`define LFE_LVL_4K          2'd0
`define LFE_LVL_2M          2'd1
`define LFE_LVL_1G          2'd2
`define LFE_LVL_512G        2'd3

// PTE bits
`define LFE_PTE_V           0
`define LFE_PTE_R           1
`define LFE_PTE_W           2
`define LFE_PTE_X           3
`define LFE_PTE_U           4
`define LFE_PTE_G           5
`define LFE_PTE_A           6
`define LFE_PTE_D           7
`define LFE_PTE_PPN_LSB     10

// FUNCTIONAL-UNIT CLASSES
`define LFE_FU_W            4
`define LFE_FU_ALU          4'd0
`define LFE_FU_BRANCH       4'd1
`define LFE_FU_JUMP         4'd2
`define LFE_FU_MUL          4'd3
`define LFE_FU_DIV          4'd4
`define LFE_FU_LOAD         4'd5
`define LFE_FU_STORE        4'd6
`define LFE_FU_AMO          4'd7
`define LFE_FU_FPU          4'd8
`define LFE_FU_FDIV         4'd9
`define LFE_FU_FLOAD        4'd10
`define LFE_FU_FSTORE       4'd11
`define LFE_FU_CSR          4'd12
`define LFE_FU_FENCE        4'd13
`define LFE_FU_SYSTEM       4'd14
`define LFE_FU_NONE         4'd15

// register operand index inside reg_valid and reg_fp
`define LFE_REG_RD          0
`define LFE_REG_RS1         1
`define LFE_REG_RS2         2
`define LFE_REG_RS3         3
`define LFE_REGN_W          5
`define LFE_IMM_W           32

// PREDECODED INSTRUCTION (F2 to F3), one lane
`define LFE_PDI_PC_LSB          0
`define LFE_PDI_FTQ_LSB         (`LFE_PDI_PC_LSB + `LFE_VA_W)
`define LFE_PDI_SLOT_LSB        (`LFE_PDI_FTQ_LSB + `LFE_FTQ_IDX_W)
`define LFE_PDI_INSTR_LSB       (`LFE_PDI_SLOT_LSB + `LFE_SLOT_W)
`define LFE_PDI_RVC_BIT         (`LFE_PDI_INSTR_LSB + `LFE_INSTR_W)
`define LFE_PDI_PTAKEN_BIT      (`LFE_PDI_RVC_BIT + 1)
`define LFE_PDI_PTARGET_LSB     (`LFE_PDI_PTAKEN_BIT + 1)
`define LFE_PDI_EXC_LSB         (`LFE_PDI_PTARGET_LSB + `LFE_VA_W)
`define LFE_PDI_EXCUP_BIT       (`LFE_PDI_EXC_LSB + `LFE_EXC_W)
`define LFE_PDI_W               (`LFE_PDI_EXCUP_BIT + 1)

// MICRO-OP (F3 to rename), one lane; the predecoded fields come first
`define LFE_UOP_FU_LSB          `LFE_PDI_W
`define LFE_UOP_RD_LSB          (`LFE_UOP_FU_LSB + `LFE_FU_W)
`define LFE_UOP_RS1_LSB         (`LFE_UOP_RD_LSB + `LFE_REGN_W)
`define LFE_UOP_RS2_LSB         (`LFE_UOP_RS1_LSB + `LFE_REGN_W)
`define LFE_UOP_RS3_LSB         (`LFE_UOP_RS2_LSB + `LFE_REGN_W)
`define LFE_UOP_RVALID_LSB      (`LFE_UOP_RS3_LSB + `LFE_REGN_W)
`define LFE_UOP_RFP_LSB         (`LFE_UOP_RVALID_LSB + 4)
`define LFE_UOP_IMM_LSB         (`LFE_UOP_RFP_LSB + 4)
`define LFE_UOP_XFER_LSB        (`LFE_UOP_IMM_LSB + `LFE_IMM_W)
`define LFE_UOP_W               (`LFE_UOP_XFER_LSB + `LFE_XFER_W)

// HISTORY AND RETURN-STACK CHECKPOINTS
`define LFE_GHIST_LEN       1024    // ring of taken-path history bits
`define LFE_GHIST_PTR_W     10
`define LFE_GHIST_BITS      2       // bits shifted per taken transfer
`define LFE_GHIST_OBS_W     64      // newest bits compared by the testbench
`define LFE_BLK_HBITS_W     6       // history bits of one block, up to three taken transfers
`define LFE_BLK_HCNT_W      2       // taken transfers of one block, 0..3
`define LFE_FOLD_W          162     // six tables: 10-bit index, 9-bit and 8-bit tag folds
`define LFE_FOLD_TABLE_W    27      // per table: index fold, tag fold A, tag fold B
`define LFE_FOLD_IDX_W      10
`define LFE_FOLD_TAGA_W     9
`define LFE_FOLD_TAGB_W     8
`define LFE_RAS_CKPT_W      13      // {alloc pointer with generation (7), depth (6)}
`define LFE_RAS_DEPTH_W     6       // speculative depth, saturating at 0 and 63
`define LFE_UBTB_ENTRIES    64
`define LFE_UBTB_IDX_W      6

// RETURN-STACK ACTIONS OF A BLOCK
`define LFE_RAS_OP_W        2
`define LFE_RAS_NONE        2'd0
`define LFE_RAS_PUSH        2'd1
`define LFE_RAS_POP         2'd2
`define LFE_RAS_POP_PUSH    2'd3
`define LFE_RAS_PUSHES      3       // pushes of one block, embedded calls and exit
`define LFE_RAS_PCNT_W      2       // embedded pushes of one block, 0..3

// PREDICTOR METADATA (P1 to FTQ, read back at commit for training)
`define LFE_TAGE_SLOTS      3       // conditional predictions per block
`define LFE_TAGE_TABLES     6
`define LFE_TAGE_HLEN_0     8       // history lengths in bits, geometric
`define LFE_TAGE_HLEN_1     16
`define LFE_TAGE_HLEN_2     32
`define LFE_TAGE_HLEN_3     64
`define LFE_TAGE_HLEN_4     128
`define LFE_TAGE_HLEN_5     256
`define LFE_TAGE_META_W     22
`define LFE_BTB_META_W      2       // transfers seen in P1, repaired block kept
`define LFE_BTB_META_SEEN   0
`define LFE_BTB_META_KEPT   1
`define LFE_ITT_META_W      1
`define LFE_META_TAGE_LSB   0
`define LFE_META_BTB_LSB    (`LFE_META_TAGE_LSB + `LFE_TAGE_META_W)
`define LFE_META_ITT_LSB    (`LFE_META_BTB_LSB + `LFE_BTB_META_W)
`define LFE_META_W          (`LFE_META_ITT_LSB + `LFE_ITT_META_W)

// TRANSFER RECORD, one predicted transfer of a block, in program order
`define LFE_XREC_VALID_BIT  0
`define LFE_XREC_POS_LSB    1       // window block: end in halfwords (1..17); trace block: slot
`define LFE_XREC_POS_W      5
`define LFE_XREC_KIND_LSB   6
`define LFE_XREC_TAKEN_BIT  9
`define LFE_XREC_HBITS_LSB  10      // history bits when taken
`define LFE_XREC_W          12
`define LFE_XRECS           3

// FETCH BLOCK (P1 to FTQ, FTQ to fetch)
`define LFE_BLK_START_LSB       0
`define LFE_BLK_NEXT_LSB        (`LFE_BLK_START_LSB + `LFE_VA_W)
`define LFE_BLK_END_LSB         (`LFE_BLK_NEXT_LSB + `LFE_VA_W)
`define LFE_BLK_TAKEN_BIT       (`LFE_BLK_END_LSB + `LFE_HOFF_W)
`define LFE_BLK_KIND_LSB        (`LFE_BLK_TAKEN_BIT + 1)
`define LFE_BLK_HPTR_LSB        (`LFE_BLK_KIND_LSB + `LFE_XFER_W)
`define LFE_BLK_HBITS_LSB       (`LFE_BLK_HPTR_LSB + `LFE_GHIST_PTR_W)
`define LFE_BLK_HCNT_LSB        (`LFE_BLK_HBITS_LSB + `LFE_BLK_HBITS_W)
`define LFE_BLK_FOLD_LSB        (`LFE_BLK_HCNT_LSB + `LFE_BLK_HCNT_W)
`define LFE_BLK_RAS_LSB         (`LFE_BLK_FOLD_LSB + `LFE_FOLD_W)
`define LFE_BLK_UHIT_BIT        (`LFE_BLK_RAS_LSB + `LFE_RAS_CKPT_W)
`define LFE_BLK_UIDX_LSB        (`LFE_BLK_UHIT_BIT + 1)
`define LFE_BLK_XREC_LSB        (`LFE_BLK_UIDX_LSB + `LFE_UBTB_IDX_W)
`define LFE_BLK_META_LSB        (`LFE_BLK_XREC_LSB + `LFE_XRECS * `LFE_XREC_W)
`define LFE_BLK_TRACE_BIT       (`LFE_BLK_META_LSB + `LFE_META_W)
`define LFE_BLK_TSET_LSB        (`LFE_BLK_TRACE_BIT + 1)
`define LFE_BLK_TWAY_LSB        (`LFE_BLK_TSET_LSB + `LFE_TC_SET_W)
`define LFE_BLK_TLEN_LSB        (`LFE_BLK_TWAY_LSB + `LFE_TC_WAY_W)
`define LFE_BLK_TPATH_LSB       (`LFE_BLK_TLEN_LSB + `LFE_TC_LEN_W)
`define LFE_BLK_TPARTIAL_BIT    (`LFE_BLK_TPATH_LSB + `LFE_TC_PATH_W)
`define LFE_BLK_TMARK_BIT       (`LFE_BLK_TPARTIAL_BIT + 1)
`define LFE_BLK_W               (`LFE_BLK_TMARK_BIT + 1)

// TRACE CACHE
`define LFE_TC_SETS         64
`define LFE_TC_SET_W        6
`define LFE_TC_WAYS         8
`define LFE_TC_WAY_W        3
`define LFE_TC_LINES        512
`define LFE_TC_LINE_W       9       // {set, way}
`define LFE_TC_UOPS         8
`define LFE_TC_LEN_W        4       // micro-ops in a line or prefix, 1..8
`define LFE_TC_SLOT_W       3       // position inside a line, 0..7
`define LFE_TC_PATH_W       4       // {embedded conditionals 0..2, outcomes with the first in bit 0}
`define LFE_TC_NAME_W       (`LFE_VA_W - 1 + `LFE_TC_PATH_W)  // {path, start VA[63:1]}
`define LFE_TC_SRCS         3       // source I-cache locations per line
`define LFE_TC_SRC_W        (1 + `LFE_IC_SET_W + `LFE_IC_WAY_W)  // valid, set, way from bit 0 up
`define LFE_CTX_W           (`LFE_ASID_W + `LFE_PRIV_W + `LFE_SATP_MODE_W)  // asid, priv, mode from bit 0 up

// stored micro-op of the trace data array
`define LFE_TCU_PC_LSB      0       // VA[63:1]
`define LFE_TCU_INSTR_LSB   (`LFE_TCU_PC_LSB + `LFE_VA_W - 1)
`define LFE_TCU_RVC_BIT     (`LFE_TCU_INSTR_LSB + `LFE_INSTR_W)
`define LFE_TCU_W           (`LFE_TCU_RVC_BIT + 1)

// line transfer record of a fill line
`define LFE_TXR_VALID_BIT   0
`define LFE_TXR_SLOT_LSB    1
`define LFE_TXR_KIND_LSB    (`LFE_TXR_SLOT_LSB + `LFE_TC_SLOT_W)
`define LFE_TXR_TAKEN_BIT   (`LFE_TXR_KIND_LSB + `LFE_XFER_W)       // stored direction
`define LFE_TXR_HBITS_LSB   (`LFE_TXR_TAKEN_BIT + 1)                // bits of the taken direction
`define LFE_TXR_END_LSB     (`LFE_TXR_HBITS_LSB + `LFE_GHIST_BITS)  // end address bits [4:1]
`define LFE_TXR_TARGET_LSB  (`LFE_TXR_END_LSB + 4)                  // taken target VA[63:1]
`define LFE_TXR_FALL_LSB    (`LFE_TXR_TARGET_LSB + `LFE_VA_W - 1)   // fall-through VA[63:1]
`define LFE_TXR_W           (`LFE_TXR_FALL_LSB + `LFE_VA_W - 1)

// fill line (fill unit to trace cache)
`define LFE_TFL_NAME_LSB    0
`define LFE_TFL_CTX_LSB     (`LFE_TFL_NAME_LSB + `LFE_TC_NAME_W)
`define LFE_TFL_LEN_LSB     (`LFE_TFL_CTX_LSB + `LFE_CTX_W)
`define LFE_TFL_NEXT_LSB    (`LFE_TFL_LEN_LSB + `LFE_TC_LEN_W)      // VA[63:1] after the last micro-op
`define LFE_TFL_XR_LSB      (`LFE_TFL_NEXT_LSB + `LFE_VA_W - 1)
`define LFE_TFL_SRC_LSB     (`LFE_TFL_XR_LSB + `LFE_XRECS * `LFE_TXR_W)
`define LFE_TFL_UOP_LSB     (`LFE_TFL_SRC_LSB + `LFE_TC_SRCS * `LFE_TC_SRC_W)
`define LFE_TFL_W           (`LFE_TFL_UOP_LSB + `LFE_TC_UOPS * `LFE_TCU_W)

// I-CACHE
`define LFE_IC_SETS         256
`define LFE_IC_SET_W        8
`define LFE_IC_WAYS         4
`define LFE_IC_WAY_W        2
`define LFE_IC_LINE_BYTES   64
`define LFE_IC_LINE_OFF_W   6
`define LFE_IC_TAG_W        34      // PA[47:14]
`define LFE_IC_FILL_BUFS    4
`define LFE_IC_HALF_W       256     // one window, one macro word

// AXI4 read master
`define LFE_AXI_ID_W        2
`define LFE_AXI_DATA_W      256
`define LFE_AXI_LEN_W       8
`define LFE_AXI_BURST_WRAP  2'd2
`define LFE_AXI_SIZE_32B    3'd5
`define LFE_AXI_RESP_OKAY   2'd0
`define LFE_AXI_RESP_SLVERR 2'd2
`define LFE_AXI_RESP_DECERR 2'd3

// ITLB
`define LFE_ITLB_ENTRIES    48
`define LFE_ITLB_IDX_W      6

// REGISTERS
`define LFE_REG_ADDR_W      8
`define LFE_REG_CTRL        8'h00
`define LFE_REG_HART_ID     8'h08
`define LFE_REG_CYCLES      8'h40
`define LFE_REG_UOPS        8'h48
`define LFE_REG_BLOCKS      8'h50
`define LFE_REG_REDIRECTS   8'h58
`define LFE_REG_DREDIRECTS  8'h60
`define LFE_REG_IC_MISSES   8'h68
`define LFE_REG_ITLB_MISSES 8'h70
`define LFE_REG_TC_HITS     8'h78
`define LFE_REG_P1_OVERRIDES 8'h80
`define LFE_REG_IC_ACCESSES 8'h88
`define LFE_REG_PF_ISSUED   8'h90
`define LFE_REG_PF_USEFUL   8'h98
`define LFE_REG_ITLB_LK_MISSES 8'ha0
`define LFE_REG_TC_PARTIAL  8'ha8
`define LFE_REG_TC_FILLS    8'hb0
`define LFE_REG_TC_DROPS    8'hb8
`define LFE_REG_TC_KILLS    8'hc0
`define LFE_REG_UOPQ_EMPTY  8'hc8
`define LFE_REG_RENAME_STALLS 8'hd0
`define LFE_REG_PAIRS       8'hd8
`define LFE_REG_P1B_OVERRIDES 8'he0
`define LFE_REG_LK_CONFLICTS 8'he8
`define LFE_REG_TC_RD_CONFLICTS 8'hf0
`define LFE_CTRL_TC_DISABLE 0
`define LFE_CTRL_PAIR_DISABLE 1

`endif
