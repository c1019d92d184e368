// every unit reads only a few of these, so unused ones are waived
// verilator lint_off UNUSEDPARAM

// sizes
localparam NUM_SLOTS_MAX = 8;
localparam SLOT_W = 3;
localparam TAG_W = 8;
localparam SEQ_W = 8;
localparam NUM_ENGINES = 16;
localparam NUM_BANKS = 8;
localparam BANK_W = 3;
localparam BLOCK_W = 8;
localparam BLOCKS = 144;
localparam INFO_BLOCKS = 132;
localparam LANES = 256;
localparam LANE_W = 8;
localparam GROUP_LANES = 32;
localparam SECTOR_BITS = 36864;
localparam SECTOR_BEATS = 4608;
localparam OUT_BEATS = 264;
localparam QUEUE_DEPTH = 16;
localparam RECORD_DEPTH = 16;
localparam READERS = 2;

// codes: A is release 1.0's code, B the recovery format
localparam CODE_SEL_W = 1;
localparam [CODE_SEL_W-1:0] CODE_SEL_A = 1'b0;
localparam [CODE_SEL_W-1:0] CODE_SEL_B = 1'b1;
localparam INFO_BLOCKS_B = 129;
localparam OUT_BEATS_B = 258;
localparam OFFSET_B_RESET = 2;

// number formats
localparam SAMPLE_W = 6;
localparam SAMPLE_ERASED_W = 7;
localparam LLR_W = 6;
localparam LLR_MAX = 31;
localparam POST_W = 8;
localparam POST_MAX = 127;
localparam MAG_W = 5;
localparam MAG_MAX = 31;
localparam TAP_W = 6;
localparam TAPS = 5;
localparam COEF_W = 5;
localparam NP_SETS = 8;
localparam METRIC_W = 18;

// counts
localparam PASS_W = 3;
localparam ITER_W = 6;
localparam UNSAT_W = 12;

// reader mode
localparam MODE_W = 2;
localparam [MODE_W-1:0] MODE_READER0 = 2'd0;
localparam [MODE_W-1:0] MODE_READER1 = 2'd1;
localparam [MODE_W-1:0] MODE_JOINT = 2'd2;

// memory words: a sample word holds reader 0's lanes below reader 1's,
// each lane {erasure flag, sample}
localparam SMP_READER_W = GROUP_LANES * SAMPLE_ERASED_W;
localparam SMP_WORD_W = READERS * SMP_READER_W;
localparam LLR_WORD_W = GROUP_LANES * LLR_W;
localparam HD_WORD_W = LANES;
localparam SMP_BANKS_W = NUM_BANKS * SMP_WORD_W;
localparam LLR_BANKS_W = NUM_BANKS * LLR_WORD_W;
localparam BANK_BLOCKS_W = NUM_BANKS * BLOCK_W;

// completion status
localparam STATUS_W = 3;
localparam [STATUS_W-1:0] ST_GOOD = 3'd0;
localparam [STATUS_W-1:0] ST_FAILED = 3'd1;
localparam [STATUS_W-1:0] ST_MISCORRECTED = 3'd2;
localparam [STATUS_W-1:0] ST_ABORTED = 3'd3;
localparam [STATUS_W-1:0] ST_FORMAT_ERROR = 3'd4;
localparam [STATUS_W-1:0] ST_RECOVERED = 3'd5;
localparam [STATUS_W-1:0] ST_RECOVERY_MISMATCH = 3'd6;

// parameter set bus: the detector's fields below the decoder's, reader 1's
// fields above the shared detector fields
localparam TARGET_W = TAPS * TAP_W;
localparam NP_W = NP_SETS * 2 * COEF_W;
localparam PS_TAPS_LSB = 0;
localparam PS_NP_LSB = 30;
localparam PS_DSHIFT_LSB = 110;
localparam PS_ASHIFT_LSB = 113;
localparam PS_OSHIFT_LSB = 116;
localparam PS_OSCALE_LSB = 120;
localparam PS_MODE_LSB = 124;
localparam PS_TAPS1_LSB = 126;
localparam PS_NP1_LSB = 156;
localparam PS_DSHIFT1_LSB = 236;
localparam PS_OFFSET_LSB = 239;
localparam PS_PASS_CAP_LSB = 242;
localparam PS_ITER_CAP_LSB = 245;
localparam PS_BUDGET_LSB = 251;
localparam PS_OFFSET_B_LSB = 257;
localparam SHIFT_W = 3;
localparam OSHIFT_W = 4;
localparam OSCALE_W = 4;
localparam OFFSET_W = 3;
localparam DET_PARAM_W = 239;
localparam PSET_W = 260;

// erasure windows, two per recovery job, window w at w * EW_ONE_W; the
// reader mask has one bit a reader, set where the window erases it
localparam POS_W = 16;
localparam EW_EN_LSB = 0;
localparam EW_FIRST_LSB = 1;
localparam EW_LAST_LSB = 17;
localparam EW_READERS_LSB = 33;
localparam EW_ONE_W = 1 + 2 * POS_W + READERS;
localparam EWIN_W = 2 * EW_ONE_W;

// slot grant, sched to sbuf
localparam GRANT_W = SLOT_W;

// sector event, sbuf to sched
localparam SEV_KIND_START = 1'b0;
localparam SEV_KIND_FILLED = 1'b1;
localparam SEV_KIND_LSB = 0;
localparam SEV_SLOT_LSB = 1;
localparam SEV_TAG_LSB = 4;
localparam SEV_LEN_OK_LSB = 12;
localparam SEV_KILLED_LSB = 13;
localparam SEV_PSET_LSB = 14;
localparam SEV_VERSION_LSB = 14 + PSET_W;
localparam SEV_W = 22 + PSET_W;

// tag lookup, sched to reg
localparam LKP_TAG_LSB = 0;
localparam LKP_SLOT_LSB = 8;
localparam LKP_W = 11;

// command, reg to sched: lookup answers and aborts in one ordered stream
localparam [1:0] CMD_JOB = 2'd0;
localparam [1:0] CMD_UNKNOWN = 2'd1;
localparam [1:0] CMD_ABORT = 2'd2;
localparam [1:0] CMD_RELEASE = 2'd3;
localparam CMD_KIND_LSB = 0;
localparam CMD_TAG_LSB = 2;
localparam CMD_SLOT_LSB = 10;
localparam CMD_IN_ORDER_LSB = 13;
localparam CMD_HOLD_LSB = 14;
localparam CMD_CODE_LSB = 15;
localparam CMD_W = 16;

// recovery job, rec to sched
localparam RJ_SLOT_LSB = 0;
localparam RJ_TAG_LSB = 3;
localparam RJ_EWIN_LSB = 11;
localparam RJ_PSET_LSB = 11 + EWIN_W;
localparam RJ_W = 11 + EWIN_W + PSET_W;

// recovery command, reg to rec: the held slot restarts under a new tag
localparam RC_SLOT_LSB = 0;
localparam RC_TAG_LSB = 3;
localparam RC_EWIN_LSB = 11;
localparam RC_PSET_LSB = 11 + EWIN_W;
localparam RC_W = 11 + EWIN_W + PSET_W;

// detector go and done
localparam DGO_SLOT_LSB = 0;
localparam DGO_PASS_LSB = 3;
localparam DGO_PARAM_LSB = 6;
localparam DGO_EWIN_LSB = 6 + DET_PARAM_W;
localparam DGO_W = 6 + DET_PARAM_W + EWIN_W;
localparam DDONE_SLOT_LSB = 0;
localparam DDONE_KILLED_LSB = 3;
localparam DDONE_W = 4;

// decoder go and done
localparam CGO_SLOT_LSB = 0;
localparam CGO_PASS_LSB = 3;
localparam CGO_BUDGET_LSB = 6;
localparam CGO_FINAL_LSB = 12;
localparam CGO_OFFSET_LSB = 13;
localparam CGO_CODE_LSB = 16;
localparam CGO_W = 17;
localparam CDONE_SLOT_LSB = 0;
localparam CDONE_CONVERGED_LSB = 3;
localparam CDONE_ITERS_LSB = 4;
localparam CDONE_UNSAT_LSB = 10;
localparam CDONE_CRC_OK_LSB = 22;
localparam CDONE_KILLED_LSB = 23;
localparam CDONE_W = 24;

// kill, sched to det, lseq, out, sbuf
localparam KILL_W = SLOT_W;

// completion, sched to out
localparam CPL_SLOT_LSB = 0;
localparam CPL_TAG_LSB = 3;
localparam CPL_SEQ_LSB = 11;
localparam CPL_STATUS_LSB = 19;
localparam CPL_PASSES_LSB = 22;
localparam CPL_ITERS_LSB = 25;
localparam CPL_UNSAT_LSB = 31;
localparam CPL_IN_ORDER_LSB = 43;
localparam CPL_HELD_LSB = 44;
localparam CPL_DATA_LSB = 45;
localparam CPL_VERSION_LSB = 46;
localparam CPL_NORMAL_LSB = 54;
localparam CPL_MODE_LSB = 55;
localparam CPL_CODE_LSB = 57;
localparam CPL_W = 58;

// released, out to sched
localparam REL_SLOT_LSB = 0;
localparam REL_TRAIN_LSB = 3;
localparam REL_READERS_LSB = 4;
localparam REL_MU_LSB = 6;
localparam REL_EPOCH_LSB = 9;
localparam REL_ABORTED_LSB = 25;
localparam REL_W = 26;

// completion record, out to reg
localparam REC_TAG_LSB = 0;
localparam REC_STATUS_LSB = 8;
localparam REC_PASSES_LSB = 11;
localparam REC_ITERS_LSB = 14;
localparam REC_UNSAT_LSB = 20;
localparam REC_HELD_LSB = 32;
localparam REC_SLOT_LSB = 33;
localparam REC_TRAINED_LSB = 36;
localparam REC_VERSION_LSB = 37;
localparam REC_CODE_LSB = 45;
localparam REC_W = 46;

// queued abort, reg to out
localparam QAB_W = TAG_W;

// sample word, sbuf input side to storage
localparam SW_SLOT_LSB = 0;
localparam SW_BLOCK_LSB = 3;
localparam SW_GROUP_LSB = 11;
localparam SW_DATA_LSB = 14;
localparam SW_W = 14 + SMP_WORD_W;

// bank-parallel access: one block index per bank
localparam BA_SLOT_LSB = 0;
localparam BA_EN_LSB = 3;
localparam BA_BLOCKS_LSB = 11;
localparam BA_REQ_W = 11 + BANK_BLOCKS_W;
localparam BA_LLR_WR_W = BA_REQ_W + LLR_BANKS_W;

// hard-decision array access
localparam HD_SLOT_LSB = 0;
localparam HD_BLOCK_LSB = 3;
localparam HD_REQ_W = 11;
localparam HD_WR_W = HD_REQ_W + HD_WORD_W;

// output stream sideband
localparam OU_TAG_LSB = 0;
localparam OU_STATUS_LSB = 8;
localparam OU_STATUS_ONLY_LSB = 11;
localparam OU_PASSES_LSB = 12;
localparam OU_CODE_LSB = 15;
localparam OU_ITERS_LSB = 16;
localparam OU_UNSAT_LSB = 24;
localparam OUT_TUSER_W = 36;


// outer erasure code
localparam GF_SYM_W = 8;
localparam OEC_CONTEXTS = 4;
localparam OEC_CTX_W = 2;
localparam OEC_GROUP_W = 15;
localparam OEC_INDEX_W = 6;
localparam OEC_G_W = 6;
localparam OEC_E_W = 2;
localparam OEC_MEMBERS_MAX = 64;
localparam OEC_COUNT_W = 7;
localparam OEC_BEAT_W = 128;
localparam OEC_WORDS = 264;

// group membership of a slot's job, reg to out
localparam MB_MEMBER_LSB = 0;
localparam MB_GROUP_LSB = 1;
localparam MB_INDEX_LSB = 16;
localparam MB_W = 22;

// collection beat, out to oec
localparam COL_DATA_LSB = 0;
localparam COL_FIRST_LSB = 128;
localparam COL_LAST_LSB = 129;
localparam COL_CUT_LSB = 130;
localparam COL_GROUP_LSB = 131;
localparam COL_INDEX_LSB = 146;
localparam COL_CODE_LSB = 152;
localparam COL_W = 153;

// rebuilt completion, oec to out
localparam RCP_TAG_LSB = 0;
localparam RCP_STATUS_LSB = 8;
localparam RCP_STATUS_ONLY_LSB = 11;
localparam RCP_CODE_LSB = 12;
localparam RCP_W = 13;

// rebuilt beat, oec to out
localparam RBT_DATA_LSB = 0;
localparam RBT_LAST_LSB = 128;
localparam RBT_W = 129;

// open command, reg to oec
localparam OPN_GROUP_LSB = 0;
localparam OPN_G_LSB = 15;
localparam OPN_E_LSB = 21;
localparam OPN_CTX_LSB = 23;
localparam OPN_CODE_LSB = 25;
localparam OPN_W = 26;

// rebuild command, reg to oec
localparam RBC_TAG_LSB = 0;
localparam RBC_CTX_LSB = 8;
localparam RBC_A_LSB = 10;
localparam RBC_B_LSB = 16;
localparam RBC_TWO_LSB = 22;
localparam RBC_W = 23;

// context state, oec to reg, one field set per context
localparam CST_OPEN_LSB = 0;
localparam CST_GROUP_LSB = 1;
localparam CST_G_LSB = 16;
localparam CST_E_LSB = 22;
localparam CST_COUNT_LSB = 24;
localparam CST_BROKEN_LSB = 31;
localparam CST_DROP_LSB = 32;
localparam CST_FROZEN_LSB = 33;
localparam CST_COLLECTING_LSB = 34;
localparam CST_BITMAP_LSB = 35;
localparam CST_CODE_LSB = 99;
localparam CST_W = 100;

// write group setting, reg to enc
localparam EGR_G_LSB = 0;
localparam EGR_E_LSB = 6;
localparam EGR_ENABLE_LSB = 8;
localparam EGR_CODE_LSB = 9;
localparam EGR_W = 10;

// encoder output sideband
localparam ENC_TUSER_PARITY = 0;
localparam ENC_TUSER_LAST_PARITY = 1;
localparam ENC_TUSER_W = 2;

// noise-predictor adaptation
localparam LMS_FRAC = 8;
localparam LMS_MU_W = 3;
localparam LMS_MU_RESET = 2;
localparam LMS_PLACES = 3;
localparam LMS_PLACES_W = 2;
localparam LMS_VERSION_W = 16;
localparam LMS_SHADOW_VERSION_W = 8;
localparam LMS_EPOCH_W = 16;
localparam LMS_LANES = 16;

// adaptation setting, reg to out
localparam LCF_EN_LSB = 0;
localparam LCF_MU_LSB = 2;
localparam LCF_EPOCH_LSB = 5;
localparam LCF_W = 21;

// training go, sched to lms
localparam LGO_SLOT_LSB = 0;
localparam LGO_READERS_LSB = 3;
localparam LGO_MU_LSB = 5;
localparam LGO_EPOCH_LSB = 8;
localparam LGO_TAPS0_LSB = 24;
localparam LGO_TAPS1_LSB = 54;
localparam LGO_CODE_LSB = 84;
localparam LGO_W = 85;

// training done, lms to sched
localparam LDN_W = SLOT_W;

// sample read for training, lms to sbuf
localparam LSR_SLOT_LSB = 0;
localparam LSR_BLOCK_LSB = 3;
localparam LSR_GROUP_LSB = 11;
localparam LSR_W = 14;

// published predictors, lms to reg
localparam LPB_READERS_LSB = 0;
localparam LPB_EPOCH_LSB = 2;
localparam LPB_NP0_LSB = 18;
localparam LPB_NP1_LSB = 98;
localparam LPB_W = 178;

// landing answer or control event, reg to lms
localparam LAN_KIND_ANSWER = 1'b0;
localparam LAN_KIND_CONTROL = 1'b1;
localparam LAN_KIND_LSB = 0;
localparam LAN_LANDED_LSB = 1;
localparam LAN_SEED_LSB = 2;
localparam LAN_NP0_LSB = 4;
localparam LAN_NP1_LSB = 84;
localparam LAN_W = 164;

// verilator lint_on UNUSEDPARAM
