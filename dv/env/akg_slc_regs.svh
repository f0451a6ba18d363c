// Register map offsets and fields

// Keep these equal to the software header include/akg_slc_regs.h, which is C and cannot be included here
localparam bit [11:0] AKG_SLC_ID_OFFSET = 12'h000;
localparam bit [31:0] AKG_SLC_ID_VALUE = 32'h414B_4753;

localparam bit [11:0] AKG_SLC_VERSION_OFFSET = 12'h004;
localparam bit [31:0] AKG_SLC_VERSION_MINOR_MASK = 32'h0000_00FF;
localparam int AKG_SLC_VERSION_MINOR_SHIFT = 0;
localparam bit [31:0] AKG_SLC_VERSION_MAJOR_MASK = 32'h0000_FF00;
localparam int AKG_SLC_VERSION_MAJOR_SHIFT = 8;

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

localparam int AKG_SLC_GMASK_MAX_PARTS = 4;
localparam bit [31:0] AKG_SLC_GMASK_GROUPS_MASK = 32'h0000_000F;
localparam int AKG_SLC_GMASK_GROUPS_SHIFT = 0;

function automatic bit [11:0] AKG_SLC_GMASK_OFFSET(int unsigned part);
  return 12'(12'h080 + 4 * part);
endfunction
