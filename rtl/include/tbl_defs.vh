// Tablas-SUL shared definitions
//
// Included inside module bodies, so every name is a localparam. Every unit
// includes the whole set and uses only part of it.
/* verilator lint_off UNUSEDPARAM */

// Link geometry
localparam integer TBL_SLOT_W = 128;
localparam integer TBL_BEAT_W = 1024;
localparam integer TBL_FLIT_W = 2048;
localparam integer TBL_BEAT_SLOTS = 8;
localparam integer TBL_FLIT_SLOTS = 16;
localparam integer TBL_PAYLOAD_SLOTS = 15;
localparam integer TBL_SLOT_IDX_W = 4;
localparam integer TBL_NSLOT_W = 4;

// Virtual channels and traffic classes
localparam integer TBL_NUM_VC = 8;
localparam integer TBL_VC_W = 3;
localparam integer TBL_NUM_CLASS = 4;
localparam integer TBL_CLASS_W = 2;
localparam integer TBL_NUM_PORT = 4;
localparam integer TBL_PORT_W = 2;
localparam integer TBL_NUM_POOL_CNT = 16;
localparam integer TBL_POOL_RES = 0;
localparam integer TBL_POOL_SHARED = 1;

// Sequence numbers and replay
localparam integer TBL_SEQ_W = 10;
localparam integer TBL_REPLAY_FLITS = 512;

// Credits
localparam integer TBL_CNT_W = 13;
localparam integer TBL_DELTA_W = 8;
localparam integer TBL_RES_SLOTS = 64;
localparam integer TBL_SHARED_SLOTS = 7552;

// Receive buffer
localparam integer TBL_RB_ROWS = 1024;
localparam integer TBL_RB_ROW_W = 10;
localparam integer TBL_RB_BANKS = 4;
localparam integer TBL_RB_BANK_ROWS = 256;
// Room for the eight rows a beat can complete, plus the three rows an open
// message holds until its last slot arrives
localparam integer TBL_RB_WQ_DEPTH = 16;
localparam integer TBL_RB_RSP_LAT = 2;

// Messages
localparam integer TBL_MSG_MAX_SLOTS = 19;
localparam integer TBL_MSG_LEN_W = 5;
localparam integer TBL_MSG_MAX_DATA = 16;
localparam integer TBL_FREE_CNT_W = 5;

// Flit types, slot 0 bits [2:0]
localparam [2:0] TBL_FT_IDLE = 3'd0;
localparam [2:0] TBL_FT_DATA = 3'd1;
localparam [2:0] TBL_FT_CREDIT = 3'd2;
localparam [2:0] TBL_FT_SYNC = 3'd3;
localparam [2:0] TBL_FT_INIT = 3'd4;

// Slot kinds
localparam [1:0] TBL_SK_EMPTY = 2'd0;
localparam [1:0] TBL_SK_HDR = 2'd1;
localparam [1:0] TBL_SK_DATA = 2'd2;
localparam [1:0] TBL_SK_STRB = 2'd3;

// Slot 0 fields
localparam integer TBL_S0_TYPE_LSB = 0;
localparam integer TBL_S0_TYPE_W = 3;
localparam integer TBL_S0_LINKUP = 3;
localparam integer TBL_S0_INIT_ACK = 4;
localparam integer TBL_S0_NAK = 5;
localparam integer TBL_S0_SEQ_LSB = 8;
localparam integer TBL_S0_ACK_LSB = 18;
localparam integer TBL_S0_CU0_LSB = 32;
localparam integer TBL_S0_CU1_LSB = 45;
localparam integer TBL_S0_KIND_LSB = 64;
localparam integer TBL_S0_KIND_W = 30;
localparam integer TBL_S0_CRC_LSB = 96;
localparam integer TBL_CRC_W = 32;

// Credit update field, 13 bits
localparam integer TBL_CU_W = 13;
localparam integer TBL_CU_VALID = 0;
localparam integer TBL_CU_VC_LSB = 1;
localparam integer TBL_CU_POOL = 4;
localparam integer TBL_CU_CNT_LSB = 5;

// Control flit payload lanes, 16 bits each
localparam integer TBL_LANE_W = 16;
localparam integer TBL_LANES_PER_SLOT = 8;

// Message header fields
localparam integer TBL_H_OP_LSB = 0;
localparam integer TBL_H_OP_W = 2;
localparam integer TBL_H_VC_LSB = 2;
localparam integer TBL_H_POOL = 5;
localparam integer TBL_H_LEN_LSB = 6;
localparam integer TBL_H_PARTIAL = 11;
localparam integer TBL_H_PORT_LSB = 12;
localparam integer TBL_H_TAG_LSB = 14;
localparam integer TBL_H_TAG_W = 10;
localparam integer TBL_H_SRC_DIE_LSB = 24;
localparam integer TBL_H_DST_DIE_LSB = 32;
localparam integer TBL_DIE_W = 8;
localparam integer TBL_H_RESP_LSB = 40;
localparam integer TBL_H_RLEN_LSB = 42;
localparam integer TBL_H_ADDR_LSB = 48;
localparam integer TBL_ADDR_W = 48;

// Message opcodes
localparam [1:0] TBL_OP_RD_REQ = 2'd0;
localparam [1:0] TBL_OP_WR_REQ = 2'd1;
localparam [1:0] TBL_OP_RD_RSP = 2'd2;
localparam [1:0] TBL_OP_WR_RSP = 2'd3;

// AXI
localparam integer TBL_AXI_DATA_W = 512;
localparam integer TBL_AXI_STRB_W = 64;
localparam integer TBL_AXI_ID_W = 6;
localparam integer TBL_AXI_USER_W = 8;
localparam integer TBL_HBM_DATA_W = 1024;
localparam integer TBL_HBM_STRB_W = 128;
localparam integer TBL_HBM_ID_W = 4;
localparam integer TBL_READ_TAGS = 256;
localparam integer TBL_RTAG_W = 8;
localparam integer TBL_WRITE_PIECES = 1024;
localparam integer TBL_WTAG_W = 10;
localparam integer TBL_HBM_OUTSTANDING = 256;
localparam [1:0] TBL_RESP_OKAY = 2'd0;
localparam [1:0] TBL_RESP_SLVERR = 2'd2;
localparam [1:0] TBL_RESP_DECERR = 2'd3;
localparam [1:0] TBL_BURST_FIXED = 2'd0;
localparam [1:0] TBL_BURST_INCR = 2'd1;
localparam [1:0] TBL_BURST_WRAP = 2'd2;

// APB
localparam integer TBL_APB_ADDR_W = 12;
localparam integer TBL_APB_DATA_W = 32;

// Register reset values
localparam [7:0] TBL_DEF_WEIGHT = 8'd1;
localparam [12:0] TBL_DEF_CAP = 13'd7552;
localparam [8:0] TBL_DEF_CLASS_LIMIT = 9'd256;
localparam [7:0] TBL_DEF_CREDIT_THRESH = 8'd16;
localparam [7:0] TBL_DEF_CREDIT_TIMER = 8'd32;
localparam [15:0] TBL_DEF_SYNC_INTERVAL = 16'd512;
localparam [15:0] TBL_DEF_REPLAY_TIMEOUT = 16'd1500;
localparam [7:0] TBL_DEF_RETRY_LIMIT = 8'd8;
localparam [15:0] TBL_DEF_INIT_QUIET = 16'd1024;
localparam integer TBL_QUANTUM_SLOTS = 16;
localparam integer TBL_CLOSE_WAIT = 4;

// Inbound bridge: idle cycles before an open HBM burst is closed
localparam integer TBL_IN_MERGE_WAIT = 16;

// Inbound bridge: staging rows one class may hold, of 256
localparam integer TBL_IN_CLASS_ROWS = 192;

// Source queue row store: rows per source and single-port banks
localparam integer TBL_SQ_ROWS = 16;
localparam integer TBL_SQ_BANKS = 8;

// Packer fetch and open flit: slots the open flit holds beside the outgoing one
localparam integer TBL_PK_ACC_SLOTS = 23;

// Outbound bridge response row widths
localparam integer TBL_OB_OPEN_W = 1 + 5 + 4 + 1 + 1 + 2 + 10 + 2 + 1 + 5;
localparam integer TBL_OB_SLOT_PRE_W = 8 + 1 + 4 + 1 + 1 + 3 + TBL_OB_OPEN_W;
localparam integer TBL_OB_PRE_W = 8 * TBL_OB_SLOT_PRE_W;
localparam integer TBL_OB_ROW_W = TBL_OB_PRE_W + 2 + 3 + 4 + 1024;

// Read request header: the requester's weight of its source port
localparam integer TBL_H_WEIGHT_LSB = 96;

// Inbound read queues: bursts that may wait per source port
localparam integer TBL_IN_RDQ_PORT = 256;

/* verilator lint_on UNUSEDPARAM */
