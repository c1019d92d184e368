// verilator lint_off UNUSEDPARAM

// slot states of the scheduler's slot table
localparam SLOT_STATE_W = 4;
localparam [SLOT_STATE_W-1:0] SS_FREE = 4'd0;
localparam [SLOT_STATE_W-1:0] SS_FILLING = 4'd1;
localparam [SLOT_STATE_W-1:0] SS_WAIT_DET = 4'd2;
localparam [SLOT_STATE_W-1:0] SS_IN_DET = 4'd3;
localparam [SLOT_STATE_W-1:0] SS_WAIT_DEC = 4'd4;
localparam [SLOT_STATE_W-1:0] SS_IN_DEC = 4'd5;
localparam [SLOT_STATE_W-1:0] SS_DONE = 4'd6;
localparam [SLOT_STATE_W-1:0] SS_HELD = 4'd7;
localparam [SLOT_STATE_W-1:0] SS_TRAIN = 4'd8;

// units that take a kill
localparam KILL_UNITS = 4;
localparam KILL_SBF = 0;
localparam KILL_DET = 1;
localparam KILL_DEC = 2;
localparam KILL_OUT = 3;

// verilator lint_on UNUSEDPARAM
