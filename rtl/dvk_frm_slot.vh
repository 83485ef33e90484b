// Slot geometry shared by the frame unit's checks and hold

localparam integer SLOT = DVK_PILOT_GAP;
localparam integer SLOT_W = 8;
localparam integer GROUPS = (SPC >= SLOT) ? (SPC / SLOT) : 1;
localparam integer DEC_A_W = SLOT_W - $clog2(GROUPS);
