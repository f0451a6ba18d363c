// Tag pipeline op fields
  localparam P_QID = 0;
  localparam P_WRITE = P_QID + `AKG_QID_W;
  localparam P_PART = P_WRITE + 1;
  localparam P_APART = P_PART + `AKG_PART_W;
  localparam P_STASH = P_APART + `AKG_PART_W;
  localparam P_SLOT = P_STASH + 1;
  localparam P_HALF = P_SLOT + `AKG_SLOT_W;
  localparam P_HFULL = P_HALF + 2;
  localparam P_MIDX = P_HFULL + 2;
  localparam P_FWAY = P_MIDX + MSHR_W;
  localparam P_FRESP = P_FWAY + WAY_W;
  localparam P_FNOAL = P_FRESP + 2;
  localparam P_LINE = P_FNOAL + 1;
