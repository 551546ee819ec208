// Load-address predictor sizes and entry fields.
`ifndef OOE_LAP_DEFS_VH
`define OOE_LAP_DEFS_VH

`define OOE_LAP_ADDR_W       40
`define OOE_LAP_BANKS        4
`define OOE_LAP_BANK_DEPTH   256
`define OOE_LAP_INDEX_W      8       // pc[11:4]
`define OOE_LAP_KEY_W        18      // pc[19:2]
`define OOE_LAP_STRIDE_W     16
`define OOE_LAP_HISTORY_W    10
`define OOE_LAP_CONTEXT_DEPTH 1024
`define OOE_LAP_RECORDS      8       // in-flight records
`define OOE_LAP_COUNT_W      7       // accept and pending counts of a record
`define OOE_LAP_FACTOR_W     7       // stride multiple of a lookup
`define OOE_LAP_RECORD_W     3       // record number

// ENTRY FIELDS
`define OOE_LAPE_TAG_LSB          0
`define OOE_LAPE_TAG_MSB          7
`define OOE_LAPE_LAST_LSB         8
`define OOE_LAPE_LAST_MSB         47
`define OOE_LAPE_STRIDE_LSB       48
`define OOE_LAPE_STRIDE_MSB       63
`define OOE_LAPE_STRIDE_CONF_LSB  64
`define OOE_LAPE_STRIDE_CONF_MSB  65
`define OOE_LAPE_HISTORY_LSB      66
`define OOE_LAPE_HISTORY_MSB      75
`define OOE_LAPE_CTX_VALID        76
`define OOE_LAPE_CTX_ADDR_LSB     77
`define OOE_LAPE_CTX_ADDR_MSB     116
`define OOE_LAPE_CTX_CONF_LSB     117
`define OOE_LAPE_CTX_CONF_MSB     118
`define OOE_LAPE_CHOOSER_LSB      119
`define OOE_LAPE_CHOOSER_MSB      120
`define OOE_LAPE_W                121

`endif
