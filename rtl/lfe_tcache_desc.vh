// Trace-cache descriptor, candidate and data-word layouts, shared by the lfe_tcache files.
`ifndef LFE_TCACHE_DESC_VH
`define LFE_TCACHE_DESC_VH

// SET INDEX AND TAG
// set = VA[6:1] ^ VA[12:7], tag = VA[63:7]
`define LFE_TC_TAG_W        57
`define LFE_TC_PLRU_W       7       // tree of eight ways

// DESCRIPTOR, one way of the tag/descriptor array
`define LFE_TCD_TAG_LSB     0
`define LFE_TCD_CTX_LSB     (`LFE_TCD_TAG_LSB + `LFE_TC_TAG_W)
`define LFE_TCD_PATH_LSB    (`LFE_TCD_CTX_LSB + `LFE_CTX_W)
`define LFE_TCD_LEN_LSB     (`LFE_TCD_PATH_LSB + `LFE_TC_PATH_W)
`define LFE_TCD_REC_LSB     (`LFE_TCD_LEN_LSB + `LFE_TC_LEN_W)       // three records
`define LFE_TCD_END_LSB     (`LFE_TCD_REC_LSB + `LFE_XRECS * `LFE_TCR_W)  // exit end [4:1]
`define LFE_TCD_FALL_LSB    (`LFE_TCD_END_LSB + 4)                  // VA[63:1] after the line
`define LFE_TCD_TARGET_LSB  (`LFE_TCD_FALL_LSB + `LFE_VA_W - 1)      // exit target VA[63:1]
`define LFE_TCD_ALT0_LSB    (`LFE_TCD_TARGET_LSB + `LFE_VA_W - 1)    // off-path or return VA[63:1]
`define LFE_TCD_ALT1_LSB    (`LFE_TCD_ALT0_LSB + `LFE_VA_W - 1)
`define LFE_TCD_TERM_LSB    (`LFE_TCD_ALT1_LSB + `LFE_VA_W - 1)      // exit record, 3 for none
`define LFE_TCD_C0REC_BIT   (`LFE_TCD_TERM_LSB + 2)                 // first branch is record 1
`define LFE_TCD_LEN0_LSB    (`LFE_TCD_C0REC_BIT + 1)                // prefix through branch 0
`define LFE_TCD_LEN1_LSB    (`LFE_TCD_LEN0_LSB + `LFE_TC_LEN_W)      // prefix through branch 1
`define LFE_TCD_W           384

// transfer record inside a descriptor
`define LFE_TCR_VALID_BIT   0
`define LFE_TCR_SLOT_LSB    1
`define LFE_TCR_KIND_LSB    (`LFE_TCR_SLOT_LSB + `LFE_TC_SLOT_W)
`define LFE_TCR_TAKEN_BIT   (`LFE_TCR_KIND_LSB + `LFE_XFER_W)
`define LFE_TCR_HBITS_LSB   (`LFE_TCR_TAKEN_BIT + 1)
`define LFE_TCR_W           (`LFE_TCR_HBITS_LSB + `LFE_GHIST_BITS)

`define LFE_TCD_ROW_W       (`LFE_TC_WAYS * `LFE_TCD_W)
`define LFE_TCD_WORD_W      512     // tag RAM word of one way, the descriptor zero-padded
`define LFE_TC_HASH_W       10      // fold of tag and context kept per line for the writer

// CANDIDATE, a matching way carried from P0 to P1 (descriptor from the path field up)
`define LFE_TCC_VALID_BIT   0
`define LFE_TCC_WAY_LSB     1
`define LFE_TCC_DESC_LSB    (`LFE_TCC_WAY_LSB + `LFE_TC_WAY_W)
`define LFE_TCC_W           (`LFE_TCC_DESC_LSB + `LFE_TCD_W - `LFE_TCD_PATH_LSB)

// DATA WORD, one line of the data array
`define LFE_TCW_UOP_LSB     0
`define LFE_TCW_NAME_LSB    (`LFE_TCW_UOP_LSB + `LFE_TC_UOPS * `LFE_TCU_W)
`define LFE_TCW_USED_W      (`LFE_TCW_NAME_LSB + `LFE_TC_NAME_W)
`define LFE_TCW_W           1024

`endif
