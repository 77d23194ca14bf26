// Opcodes, error codes and connection steps shared by the sequencers and their payloads.

// Error cause in the configuration record, above the named fields
localparam CAUSE_LO = 448;

localparam [7:0] OP_CONN_CREATE = 8'h01;
localparam [7:0] OP_CONN_MODIFY = 8'h02;
localparam [7:0] OP_CONN_DESTROY = 8'h03;
localparam [7:0] OP_CONN_QUERY = 8'h04;
localparam [7:0] OP_REGION_REGISTER = 8'h10;
localparam [7:0] OP_REGION_DEREGISTER = 8'h11;
localparam [7:0] OP_CQ_CREATE = 8'h20;
localparam [7:0] OP_CQ_DESTROY = 8'h21;
localparam [7:0] OP_VECTOR_SET = 8'h30;

// Mailbox error codes
localparam [3:0] ERR_OK = 4'd0;
localparam [3:0] ERR_BAD_ARGUMENT = 4'd1;
localparam [3:0] ERR_IN_USE = 4'd2;
localparam [3:0] ERR_NOT_FOUND = 4'd3;
localparam [3:0] ERR_HASH_FULL = 4'd4;
localparam [3:0] ERR_INITIALIZING = 4'd5;
localparam [3:0] ERR_REGION_BUSY = 4'd6;

// Steps of the connection sequencer
localparam [STEP_W-1:0] S_IDLE = 6'd0;
localparam [STEP_W-1:0] S_CHECK = 6'd1;
localparam [STEP_W-1:0] S_DECIDE = 6'd2;
localparam [STEP_W-1:0] S_CFG_SNAP = 6'd3;
localparam [STEP_W-1:0] S_CFG_WAIT = 6'd4;
localparam [STEP_W-1:0] S_HASH_QUERY = 6'd5;
localparam [STEP_W-1:0] S_C_CFG = 6'd7;
localparam [STEP_W-1:0] S_C_REQ_LOCK = 6'd8;
localparam [STEP_W-1:0] S_C_REQ_WB = 6'd9;
localparam [STEP_W-1:0] S_C_RSP_LOCK = 6'd10;
localparam [STEP_W-1:0] S_C_RSP_WB = 6'd11;
localparam [STEP_W-1:0] S_C_GAP = 6'd12;
localparam [STEP_W-1:0] S_C_TIMER = 6'd13;
localparam [STEP_W-1:0] S_C_PCLR = 6'd14;
localparam [STEP_W-1:0] S_C_PRATE = 6'd15;
localparam [STEP_W-1:0] S_C_CC = 6'd16;
localparam [STEP_W-1:0] S_C_WQ = 6'd17;
localparam [STEP_W-1:0] S_C_PLC = 6'd18;
localparam [STEP_W-1:0] S_C_ACK = 6'd19;
localparam [STEP_W-1:0] S_C_REF = 6'd20;
localparam [STEP_W-1:0] S_C_HASH = 6'd21;
localparam [STEP_W-1:0] S_M_PRATE = 6'd22;
localparam [STEP_W-1:0] S_M_CC = 6'd23;
localparam [STEP_W-1:0] S_M_CFG = 6'd24;
localparam [STEP_W-1:0] S_M_TIMER = 6'd25;
localparam [STEP_W-1:0] S_M_WQ = 6'd26;
localparam [STEP_W-1:0] S_M_ACK = 6'd27;
localparam [STEP_W-1:0] S_M_EVENT = 6'd28;
localparam [STEP_W-1:0] S_D_HASH = 6'd29;
localparam [STEP_W-1:0] S_D_CFG = 6'd30;
localparam [STEP_W-1:0] S_D_PCLR = 6'd31;
localparam [STEP_W-1:0] S_D_TIMER = 6'd32;
localparam [STEP_W-1:0] S_D_ACK = 6'd33;
localparam [STEP_W-1:0] S_D_WAIT = 6'd34;
localparam [STEP_W-1:0] S_D_WQ = 6'd35;
localparam [STEP_W-1:0] S_D_GAP = 6'd36;
localparam [STEP_W-1:0] S_D_REF = 6'd37;
localparam [STEP_W-1:0] S_D_FREE = 6'd38;
localparam [STEP_W-1:0] S_Q_REQ = 6'd39;
localparam [STEP_W-1:0] S_Q_RSP = 6'd40;
localparam [STEP_W-1:0] S_E_SNAP = 6'd43;
localparam [STEP_W-1:0] S_E_WB = 6'd44;
localparam [STEP_W-1:0] S_E_EVENT = 6'd45;
localparam [STEP_W-1:0] S_FINISH = 6'd46;
localparam [STEP_W-1:0] S_Q_GAP = 6'd47;
localparam [STEP_W-1:0] S_Q_TIMER = 6'd48;
localparam [STEP_W-1:0] S_Q_WQ = 6'd49;
