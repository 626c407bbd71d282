// Tablas-SUL register map
//
// Every unit that includes the map uses only part of it.
/* verilator lint_off UNUSEDPARAM */

localparam [11:0] TBL_REG_ID = 12'h000;
localparam [11:0] TBL_REG_LINK_CTRL = 12'h004;
localparam [11:0] TBL_REG_LINK_STATUS = 12'h008;
localparam [11:0] TBL_REG_DIE_ID = 12'h00C;
localparam [11:0] TBL_REG_IRQ_STATUS = 12'h010;
localparam [11:0] TBL_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] TBL_REG_VC_WEIGHT_LO = 12'h020;
localparam [11:0] TBL_REG_VC_WEIGHT_HI = 12'h024;
localparam [11:0] TBL_REG_PORT_WEIGHT = 12'h028;
localparam [11:0] TBL_REG_VC_CAP0 = 12'h040;
localparam [11:0] TBL_REG_CLASS_LIMIT0 = 12'h060;
localparam [11:0] TBL_REG_CREDIT_CFG = 12'h070;
localparam [11:0] TBL_REG_SYNC_INTERVAL = 12'h074;
localparam [11:0] TBL_REG_REPLAY_TIMEOUT = 12'h078;
localparam [11:0] TBL_REG_RETRY_LIMIT = 12'h07C;
localparam [11:0] TBL_REG_INIT_QUIET = 12'h080;
localparam [11:0] TBL_REG_CNT_CRC = 12'h100;
localparam [11:0] TBL_REG_CNT_SEQ = 12'h104;
localparam [11:0] TBL_REG_CNT_REPLAY = 12'h108;
localparam [11:0] TBL_REG_CNT_TIMEOUT = 12'h10C;
localparam [11:0] TBL_REG_CNT_SYNC = 12'h110;
localparam [11:0] TBL_REG_CNT_PROTOCOL = 12'h114;

localparam [31:0] TBL_ID_VALUE = 32'h5442_4C01;

// Interrupt status bits
localparam integer TBL_IRQ_CRC = 0;
localparam integer TBL_IRQ_SEQ = 1;
localparam integer TBL_IRQ_REPLAY = 2;
localparam integer TBL_IRQ_TIMEOUT = 3;
localparam integer TBL_IRQ_SYNC = 4;
localparam integer TBL_IRQ_PROTOCOL = 5;
localparam integer TBL_IRQ_LINK_FAIL = 6;
localparam integer TBL_IRQ_PEER_RESET = 7;
localparam integer TBL_IRQ_LINK_UP = 8;
localparam integer TBL_NUM_IRQ = 9;

/* verilator lint_on UNUSEDPARAM */
