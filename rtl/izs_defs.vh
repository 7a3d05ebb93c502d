// Shared widths, record fields and codes of the Izmir-SPS engine.
`ifndef IZS_DEFS_VH
`define IZS_DEFS_VH

// WIDTHS
`define IZS_BEAM_W 6
`define IZS_BEAM_CNT_W 7
`define IZS_SAMPLE_W 48
`define IZS_BLK_W 32
`define IZS_ROW_W 10
`define IZS_ROWS 1024
`define IZS_ROWS_PER_BEAT 8
`define IZS_ROW_BEATS 128
`define IZS_CHANNELS 768
`define IZS_CHAN_PER_BEAT 16
`define IZS_SPEC_BEATS 48
`define IZS_L1_W 16
`define IZS_L2_W 20
`define IZS_SNR_W 16
`define IZS_LIVE_W 11
`define IZS_ADDR_W 40
`define IZS_AXI_ID_W 6
`define IZS_AXI_DATA_W 256
`define IZS_REC_W 128
`define IZS_POS_W 10
`define IZS_TPOS_W 12
`define IZS_TAG_W 4
`define IZS_PASSES 6
`define IZS_PASS_W 3
`define IZS_PASS_ROWS 8  // stream rows per beam, the pass count rounded up to a power of two
`define IZS_DEC_TILE_LOW 16  // first tile searched by passes 1 and up
`define IZS_LANES 8
`define IZS_WIDTHS 9

// STREAMS
// A stream is one (beam, pass) pair. Per-stream arrays hold MAX_BEAMS x IZS_PASS_ROWS rows and
// are indexed {beam, pass}, so no index that the field widths allow can pass their end.
`define IZS_STREAM(beam, pass) {beam, pass}

// SPECTRUM STORE
// The input FIFO holds two frames, a late one and the on-time one behind it, because the arrival
// rule lets both come in one burst at line rate.
`define IZS_BUF_SLOTS(max_beams) (2 * (max_beams))
`define IZS_SLOT_W(max_beams) $clog2(`IZS_BUF_SLOTS(max_beams))

// MEMORY LAYOUT
`define IZS_BUF_SHIFT 21
`define IZS_DEC_BUF_SHIFT 20
`define IZS_DEC_PASS_SHIFT 22
`define IZS_TRIAL_SHIFT 16
`define IZS_ROW_SHIFT 6
`define IZS_CARRY_SHIFT 8
`define IZS_CARRY_PASS_SHIFT 17
`define IZS_CARRY_BEAM_SHIFT 20
`define IZS_BEAM_REGION_SHIFT 25

// RECORD FIELDS
`define IZS_REC_FLAGS 7:0
`define IZS_REC_BEAM 13:8
`define IZS_REC_PASS 125:123
`define IZS_REC_TRIAL 25:16
`define IZS_REC_WIDTH 29:26
`define IZS_REC_COUNT 31:16
`define IZS_REC_SAMPLE 79:32
`define IZS_REC_SNR 95:80
`define IZS_REC_BLOCK 111:80
`define IZS_REC_LIVE 122:112

// RECORD FLAGS
`define IZS_FLAG_SUMMARY 0
`define IZS_FLAG_STORM 1
`define IZS_FLAG_SHED 2
`define IZS_FLAG_MEM_ERR 3
`define IZS_FLAG_COLD 4
`define IZS_FLAG_PARTIAL 5
`define IZS_FLAG_CFG_EDGE 6
`define IZS_FLAG_EDGE 7

// REGISTER ADDRESSES
`define IZS_REG_ID 16'h0000
`define IZS_REG_CTRL 16'h0004
`define IZS_REG_BEAMS 16'h0008
`define IZS_REG_PASS_EN 16'h000C
`define IZS_REG_SNR_THR 16'h0010
`define IZS_REG_MEM_BASE_LO 16'h0014
`define IZS_REG_MEM_BASE_HI 16'h0018
`define IZS_REG_CMD 16'h0020
`define IZS_REG_STATUS 16'h0024
`define IZS_REG_IRQ_STATUS 16'h0028
`define IZS_REG_IRQ_ENABLE 16'h002C
`define IZS_REG_FRAME_LO 16'h0030
`define IZS_REG_FRAME_HI 16'h0034
`define IZS_REG_CNT_BASE 16'h0040
`define IZS_REG_REMAP_BASE 16'h1000
`define IZS_REG_MASK_BASE 16'h2000
`define IZS_ID_VALUE 32'h1250_0101

// CTRL FIELDS
`define IZS_CTRL_DEC_SUM_BIT 16  // DEC_SUMp is bit 16 + p

// COMMANDS
`define IZS_CMD_COMMIT 32'd1
`define IZS_CMD_RUN 32'd2
`define IZS_CMD_STOP 32'd3

// IRQ BITS
`define IZS_IRQ_DROP 0
`define IZS_IRQ_FRAMING 1
`define IZS_IRQ_SHED 2
`define IZS_IRQ_AXI_ERR 3
`define IZS_IRQ_STORM 4
`define IZS_IRQ_STOPPED 5
`define IZS_IRQ_COMMIT_DONE 6
`define IZS_IRQ_BITS 7

// COUNTER INDICES (address = CNT_BASE + 4 x index)
`define IZS_CNT_DROPPED 0
`define IZS_CNT_SHORT 1
`define IZS_CNT_LONG 2
`define IZS_CNT_BAD_BEAM 3
`define IZS_CNT_MISSING 4
`define IZS_CNT_SHED 5
`define IZS_CNT_RD_ERR 6
`define IZS_CNT_WR_ERR 7
`define IZS_CNT_CAND 8
`define IZS_CNT_STORM 9
`define IZS_CNT_CYCLES 10
`define IZS_CNT_BUSY_TREE1 11
`define IZS_CNT_BUSY_TREE2 12
`define IZS_CNT_BUSY_BACK 13
`define IZS_CNT_JOBS 14
`define IZS_COUNTERS 15

// DETREND AND THRESHOLD CONSTANTS
`define IZS_DT_SLOPE_MUL 8389
`define IZS_DT_SLOPE_SHIFT 24
`define IZS_DT_GAUSS_Q14 20534
`define IZS_DT_SIGMA_FLOOR 16
`define IZS_SQRT_HALF_Q15 23170
`define IZS_PEAKS_PER_TRIAL 16
`define IZS_CAND_CAP 32

// WDMA BLOCK EVENTS
`define IZS_WB_OPEN 1'b0
`define IZS_WB_DONE 1'b1

`endif
