// =============================================================================
// pdm_fsw_states.vh : sequencer states
// =============================================================================

localparam integer FSW_STATE_W     = 5;

// Initialization and switch
localparam [4:0]   FSW_IDLE        = 5'd0;
localparam [4:0]   FSW_INIT        = 5'd1;
localparam [4:0]   FSW_SW_SETTLE   = 5'd2;
localparam [4:0]   FSW_SW_SLOT     = 5'd3;
localparam [4:0]   FSW_SW_PULLIN   = 5'd4;
localparam [4:0]   FSW_SW_QUIET    = 5'd5;
localparam [4:0]   FSW_SW_DRAIN    = 5'd6;
localparam [4:0]   FSW_SW_FSPOP    = 5'd7;
localparam [4:0]   FSW_SW_ACK      = 5'd8;
localparam [4:0]   FSW_SW_READY    = 5'd9;
localparam [4:0]   FSW_SW_RESUME   = 5'd10;
localparam [4:0]   FSW_SW_ON       = 5'd11;

// Return after an abort
localparam [4:0]   FSW_RC_WITHDRAW = 5'd12;
localparam [4:0]   FSW_RC_REQ      = 5'd13;
localparam [4:0]   FSW_RC_LOAD     = 5'd14;
localparam [4:0]   FSW_RC_WRITE    = 5'd15;
localparam [4:0]   FSW_RC_TFC      = 5'd16;
localparam [4:0]   FSW_FATAL       = 5'd17;

// CA training sessions
localparam [4:0]   FSW_CT_BEGIN    = 5'd18;
localparam [4:0]   FSW_CT_SESSION  = 5'd19;
localparam [4:0]   FSW_CT_SLOT     = 5'd20;
localparam [4:0]   FSW_CT_ENTER    = 5'd21;
localparam [4:0]   FSW_CT_LOAD     = 5'd22;
localparam [4:0]   FSW_CT_RUN      = 5'd23;
localparam [4:0]   FSW_CT_BACK     = 5'd24;
localparam [4:0]   FSW_CT_EXIT     = 5'd25;
localparam [4:0]   FSW_CT_VREF     = 5'd26;
localparam [4:0]   FSW_CT_NEXT     = 5'd27;
localparam [4:0]   FSW_CT_END      = 5'd28;

// DQ training
localparam [4:0]   FSW_DQ_WRITE    = 5'd29;
localparam [4:0]   FSW_DQ_TRAIN    = 5'd30;
localparam [4:0]   FSW_DQ_VREF     = 5'd31;
