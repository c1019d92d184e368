// verilator lint_off UNUSEDPARAM

// slot states of the scheduler's slot table
localparam SLOT_STATE_W = 3;
localparam [SLOT_STATE_W-1:0] SS_FREE = 3'd0;
localparam [SLOT_STATE_W-1:0] SS_FILLING = 3'd1;
localparam [SLOT_STATE_W-1:0] SS_WAIT_DET = 3'd2;
localparam [SLOT_STATE_W-1:0] SS_IN_DET = 3'd3;
localparam [SLOT_STATE_W-1:0] SS_WAIT_DEC = 3'd4;
localparam [SLOT_STATE_W-1:0] SS_IN_DEC = 3'd5;
localparam [SLOT_STATE_W-1:0] SS_DONE = 3'd6;
localparam [SLOT_STATE_W-1:0] SS_HELD = 3'd7;

// units that take a kill
localparam KILL_UNITS = 4;
localparam KILL_SBF = 0;
localparam KILL_DET = 1;
localparam KILL_DEC = 2;
localparam KILL_OUT = 3;

// verilator lint_on UNUSEDPARAM
