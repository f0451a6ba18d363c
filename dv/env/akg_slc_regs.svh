// Register map offsets and fields

// Keep these equal to the software header include/akg_slc_regs.h, which is C and cannot be included here
localparam bit [11:0] AKG_SLC_ID_OFFSET = 12'h000;
localparam bit [31:0] AKG_SLC_ID_VALUE = 32'h414B_4753;

localparam bit [11:0] AKG_SLC_VERSION_OFFSET = 12'h004;
localparam bit [31:0] AKG_SLC_VERSION_MINOR_MASK = 32'h0000_00FF;
localparam int AKG_SLC_VERSION_MINOR_SHIFT = 0;
localparam bit [31:0] AKG_SLC_VERSION_MAJOR_MASK = 32'h0000_FF00;
localparam int AKG_SLC_VERSION_MAJOR_SHIFT = 8;
localparam bit [31:0] AKG_SLC_VERSION_MINOR_VALUE = 32'h03;
localparam bit [31:0] AKG_SLC_VERSION_MAJOR_VALUE = 32'h00;

localparam bit [11:0] AKG_SLC_BUILD0_OFFSET = 12'h008;
localparam bit [31:0] AKG_SLC_BUILD0_WAYS_MASK = 32'h0000_00FF;
localparam int AKG_SLC_BUILD0_WAYS_SHIFT = 0;
localparam bit [31:0] AKG_SLC_BUILD0_SET_BITS_MASK = 32'h0000_FF00;
localparam int AKG_SLC_BUILD0_SET_BITS_SHIFT = 8;
localparam bit [31:0] AKG_SLC_BUILD0_PARTS_MASK = 32'h00FF_0000;
localparam int AKG_SLC_BUILD0_PARTS_SHIFT = 16;

localparam bit [11:0] AKG_SLC_BUILD1_OFFSET = 12'h00C;
localparam bit [31:0] AKG_SLC_BUILD1_MSHRS_MASK = 32'h0000_00FF;
localparam int AKG_SLC_BUILD1_MSHRS_SHIFT = 0;
localparam bit [31:0] AKG_SLC_BUILD1_WBUFS_MASK = 32'h0000_FF00;
localparam int AKG_SLC_BUILD1_WBUFS_SHIFT = 8;

localparam bit [11:0] AKG_SLC_STATUS_OFFSET = 12'h010;
localparam bit [31:0] AKG_SLC_STATUS_INIT_DONE_MASK = 32'h0000_0001;
localparam int AKG_SLC_STATUS_INIT_DONE_SHIFT = 0;

localparam bit [11:0] AKG_SLC_IRQ_STATUS_OFFSET = 12'h014;
localparam bit [11:0] AKG_SLC_IRQ_ENABLE_OFFSET = 12'h018;
localparam bit [31:0] AKG_SLC_IRQ_ERROR_MASK = 32'h0000_0001;
localparam int AKG_SLC_IRQ_ERROR_SHIFT = 0;
localparam bit [31:0] AKG_SLC_IRQ_MAINT_DONE_MASK = 32'h0000_0002;
localparam int AKG_SLC_IRQ_MAINT_DONE_SHIFT = 1;
localparam bit [31:0] AKG_SLC_IRQ_FLT_MASK = 32'h0000_0004;
localparam int AKG_SLC_IRQ_FLT_SHIFT = 2;
localparam bit [31:0] AKG_SLC_IRQ_ALL_MASK = 32'h0000_0007;

localparam bit [11:0] AKG_SLC_MAINT_CMD_OFFSET = 12'h020;
localparam bit [31:0] AKG_SLC_MAINT_CMD_OP_MASK = 32'h0000_0003;
localparam int AKG_SLC_MAINT_CMD_OP_SHIFT = 0;
localparam bit [31:0] AKG_SLC_MAINT_CMD_SCOPE_MASK = 32'h0000_000C;
localparam int AKG_SLC_MAINT_CMD_SCOPE_SHIFT = 2;
localparam bit [31:0] AKG_SLC_MAINT_CMD_PART_MASK = 32'h0000_0030;
localparam int AKG_SLC_MAINT_CMD_PART_SHIFT = 4;
localparam int AKG_SLC_MAINT_OP_NONE = 0;
localparam int AKG_SLC_MAINT_OP_CLEAN = 1;
localparam int AKG_SLC_MAINT_OP_INVALIDATE = 2;
localparam int AKG_SLC_MAINT_OP_CLEAN_INVALIDATE = 3;
localparam int AKG_SLC_MAINT_SCOPE_RANGE = 0;
localparam int AKG_SLC_MAINT_SCOPE_SETWAY = 1;
localparam int AKG_SLC_MAINT_SCOPE_PART = 2;

function automatic bit [31:0] AKG_SLC_MAINT_CMD(int unsigned op, int unsigned scope, int unsigned part);
  return ((32'(op) << AKG_SLC_MAINT_CMD_OP_SHIFT) & AKG_SLC_MAINT_CMD_OP_MASK) |
         ((32'(scope) << AKG_SLC_MAINT_CMD_SCOPE_SHIFT) & AKG_SLC_MAINT_CMD_SCOPE_MASK) |
         ((32'(part) << AKG_SLC_MAINT_CMD_PART_SHIFT) & AKG_SLC_MAINT_CMD_PART_MASK);
endfunction

localparam bit [11:0] AKG_SLC_MAINT_STATUS_OFFSET = 12'h024;
localparam bit [31:0] AKG_SLC_MAINT_STATUS_BUSY_MASK = 32'h0000_0001;
localparam int AKG_SLC_MAINT_STATUS_BUSY_SHIFT = 0;
localparam bit [31:0] AKG_SLC_MAINT_STATUS_DONE_MASK = 32'h0000_0002;
localparam int AKG_SLC_MAINT_STATUS_DONE_SHIFT = 1;

localparam bit [11:0] AKG_SLC_MAINT_BASE_LO_OFFSET = 12'h028;
localparam bit [31:0] AKG_SLC_MAINT_BASE_LO_ADDR_MASK = 32'hFFFF_FFC0;
localparam bit [11:0] AKG_SLC_MAINT_BASE_HI_OFFSET = 12'h02C;
localparam bit [31:0] AKG_SLC_MAINT_BASE_HI_ADDR_MASK = 32'h0000_00FF;
localparam bit [11:0] AKG_SLC_MAINT_LINES_OFFSET = 12'h030;
localparam bit [31:0] AKG_SLC_MAINT_LINES_MASK = 32'hFFFF_FFFF;

localparam bit [11:0] AKG_SLC_MAINT_SETWAY_OFFSET = 12'h034;
localparam bit [31:0] AKG_SLC_MAINT_SETWAY_SET_MASK = 32'h0000_FFFF;
localparam int AKG_SLC_MAINT_SETWAY_SET_SHIFT = 0;
localparam bit [31:0] AKG_SLC_MAINT_SETWAY_WAY_MASK = 32'h00FF_0000;
localparam int AKG_SLC_MAINT_SETWAY_WAY_SHIFT = 16;

localparam bit [11:0] AKG_SLC_SCRUB_CTRL_OFFSET = 12'h038;
localparam bit [31:0] AKG_SLC_SCRUB_CTRL_ENABLE_MASK = 32'h0000_0001;
localparam int AKG_SLC_SCRUB_CTRL_ENABLE_SHIFT = 0;
localparam bit [31:0] AKG_SLC_SCRUB_CTRL_INTERVAL_MASK = 32'hFFFF_FF00;
localparam int AKG_SLC_SCRUB_CTRL_INTERVAL_SHIFT = 8;
localparam int AKG_SLC_SCRUB_INTERVAL_MIN = 4;
localparam bit [31:0] AKG_SLC_SCRUB_CTRL_RESET = 32'h0000_0401;

function automatic bit [31:0] AKG_SLC_SCRUB_CTRL(bit enable, int unsigned interval);
  return ((32'(enable) << AKG_SLC_SCRUB_CTRL_ENABLE_SHIFT) & AKG_SLC_SCRUB_CTRL_ENABLE_MASK) |
         ((32'(interval) << AKG_SLC_SCRUB_CTRL_INTERVAL_SHIFT) & AKG_SLC_SCRUB_CTRL_INTERVAL_MASK);
endfunction

localparam bit [11:0] AKG_SLC_ERR_STATUS_OFFSET = 12'h040;
localparam bit [31:0] AKG_SLC_ERR_STATUS_CLASS_MASK = 32'h0000_000F;
localparam int AKG_SLC_ERR_STATUS_CLASS_SHIFT = 0;
localparam bit [31:0] AKG_SLC_ERR_STATUS_VALID_MASK = 32'h0000_0100;
localparam int AKG_SLC_ERR_STATUS_VALID_SHIFT = 8;
localparam bit [31:0] AKG_SLC_ERR_STATUS_OVERFLOW_MASK = 32'h0000_0200;
localparam int AKG_SLC_ERR_STATUS_OVERFLOW_SHIFT = 9;

localparam bit [11:0] AKG_SLC_ERR_ADDR_LO_OFFSET = 12'h044;
localparam bit [11:0] AKG_SLC_ERR_ADDR_HI_OFFSET = 12'h048;
localparam bit [31:0] AKG_SLC_ERR_ADDR_HI_ADDR_MASK = 32'h0000_00FF;

localparam int AKG_SLC_ERR_COUNT_WORDS = 8;
localparam bit [31:0] AKG_SLC_ERR_COUNT_LOW_MASK = 32'h0000_FFFF;
localparam int AKG_SLC_ERR_COUNT_LOW_SHIFT = 0;
localparam bit [31:0] AKG_SLC_ERR_COUNT_HIGH_MASK = 32'hFFFF_0000;
localparam int AKG_SLC_ERR_COUNT_HIGH_SHIFT = 16;
localparam bit [31:0] AKG_SLC_ERR_COUNT_MAX = 32'hFFFF;

function automatic bit [11:0] AKG_SLC_ERR_COUNT_OFFSET(int unsigned k);
  return 12'(12'h060 + 4 * k);
endfunction

function automatic bit [11:0] AKG_SLC_ERR_COUNT_OFFSET_OF_CLASS(int unsigned class_);
  return AKG_SLC_ERR_COUNT_OFFSET(class_ >> 1);
endfunction

function automatic int unsigned AKG_SLC_ERR_COUNT_SHIFT_OF_CLASS(int unsigned class_);
  return (class_ & 1) * 16;
endfunction

localparam int AKG_SLC_ERR_MALFORMED = 1;
localparam int AKG_SLC_ERR_FILL = 2;
localparam int AKG_SLC_ERR_WBACK = 3;
localparam int AKG_SLC_ERR_WTHRU = 4;
localparam int AKG_SLC_ERR_DATA_CE = 5;
localparam int AKG_SLC_ERR_DATA_UE = 6;
localparam int AKG_SLC_ERR_TAG_CE = 7;
localparam int AKG_SLC_ERR_TAG_UE = 8;
localparam int AKG_SLC_ERR_STATE = 9;
localparam int AKG_SLC_ERR_FLT_OVF = 10;
localparam int AKG_SLC_ERR_RDB_UE = 11;
localparam int AKG_SLC_ERR_WDB_UE = 12;
localparam int AKG_SLC_ERR_WBUF_UE = 13;
localparam int AKG_SLC_ERR_MLB_UE = 14;
localparam int AKG_SLC_ERR_BUF_CE = 15;

localparam bit [31:0] AKG_SLC_ERR_ROW_MASK = 32'h0000_00FF;
localparam int AKG_SLC_ERR_ROW_SHIFT = 0;
localparam bit [31:0] AKG_SLC_ERR_RAM_MASK = 32'h0000_0F00;
localparam int AKG_SLC_ERR_RAM_SHIFT = 8;
localparam int AKG_SLC_ERR_RAM_RDB = 1;
localparam int AKG_SLC_ERR_RAM_WDB = 2;
localparam int AKG_SLC_ERR_RAM_WBUF = 3;
localparam int AKG_SLC_ERR_RAM_MLB = 4;
localparam int AKG_SLC_ERR_SET_SHIFT = 6;

localparam int AKG_SLC_GMASK_MAX_PARTS = 4;
localparam bit [31:0] AKG_SLC_GMASK_GROUPS_MASK = 32'h0000_000F;
localparam int AKG_SLC_GMASK_GROUPS_SHIFT = 0;

function automatic bit [11:0] AKG_SLC_GMASK_OFFSET(int unsigned part);
  return 12'(12'h080 + 4 * part);
endfunction

localparam int AKG_SLC_FLT_ENTRIES = 4;
localparam bit [11:0] AKG_SLC_FLT_STATUS_OFFSET = 12'h0C0;
localparam bit [31:0] AKG_SLC_FLT_STATUS_VALID_MASK = 32'h0000_000F;
localparam int AKG_SLC_FLT_STATUS_VALID_SHIFT = 0;
localparam bit [31:0] AKG_SLC_FLT_STATUS_OVERFLOW_MASK = 32'h0000_0100;
localparam int AKG_SLC_FLT_STATUS_OVERFLOW_SHIFT = 8;

localparam bit [11:0] AKG_SLC_FLT_CLEAR_OFFSET = 12'h0C4;
localparam bit [31:0] AKG_SLC_FLT_CLEAR_ENTRY_MASK = 32'h0000_000F;
localparam int AKG_SLC_FLT_CLEAR_ENTRY_SHIFT = 0;
localparam bit [31:0] AKG_SLC_FLT_CLEAR_OVERFLOW_MASK = 32'h0000_0100;
localparam int AKG_SLC_FLT_CLEAR_OVERFLOW_SHIFT = 8;

localparam bit [11:0] AKG_SLC_FLT_DROP_LO_OFFSET = 12'h0C8;
localparam bit [11:0] AKG_SLC_FLT_DROP_HI_OFFSET = 12'h0CC;
localparam bit [31:0] AKG_SLC_FLT_ADDR_LO_MASK = 32'hFFFF_FFC0;
localparam bit [31:0] AKG_SLC_FLT_ADDR_HI_MASK = 32'h0000_00FF;

function automatic bit [11:0] AKG_SLC_FLT_LINE_LO_OFFSET(int unsigned entry);
  return 12'(12'h0D0 + 8 * entry);
endfunction

function automatic bit [11:0] AKG_SLC_FLT_LINE_HI_OFFSET(int unsigned entry);
  return 12'(12'h0D4 + 8 * entry);
endfunction

localparam int AKG_SLC_CNT_MAX_PARTS = 4;

function automatic bit [11:0] AKG_SLC_CNT_OFFSET(int unsigned part);
  return 12'(12'h100 + 12'h010 * part);
endfunction

function automatic bit [11:0] AKG_SLC_CNT_HIT_OFFSET(int unsigned part);
  return AKG_SLC_CNT_OFFSET(part) + 12'h0;
endfunction

function automatic bit [11:0] AKG_SLC_CNT_MISS_OFFSET(int unsigned part);
  return AKG_SLC_CNT_OFFSET(part) + 12'h4;
endfunction

function automatic bit [11:0] AKG_SLC_CNT_EVICT_OFFSET(int unsigned part);
  return AKG_SLC_CNT_OFFSET(part) + 12'h8;
endfunction

function automatic bit [11:0] AKG_SLC_CNT_WBACK_OFFSET(int unsigned part);
  return AKG_SLC_CNT_OFFSET(part) + 12'hC;
endfunction

localparam bit [31:0] AKG_SLC_LARGE_BUILD0 = 32'h0004_0B10;
localparam bit [31:0] AKG_SLC_LARGE_BUILD1 = 32'h0000_1020;
localparam bit [31:0] AKG_SLC_SMALL_BUILD0 = 32'h0002_0A08;
localparam bit [31:0] AKG_SLC_SMALL_BUILD1 = 32'h0000_0810;
