// Placement-local record layouts shared by the placement files.
`ifndef VTR_PLC_DEFS_VH
`define VTR_PLC_DEFS_VH

// REGION ENTRY
`define VTR_PLC_REG_W 242
`define VTR_PLC_REG_VALID 241
`define VTR_PLC_REG_RIGHTS 240:237
`define VTR_PLC_REG_PAGE 236:235
`define VTR_PLC_REG_KEY 234:203
`define VTR_PLC_REG_PD 202:187
`define VTR_PLC_REG_BASE 186:123
`define VTR_PLC_REG_END 122:58  // base plus length, 65 bits
`define VTR_PLC_REG_TABLE 57:0    // page-table base bits 63:6

// CONNECTION ENTRY
`define VTR_PLC_CONN_W 18
`define VTR_PLC_CONN_PD 17:2
`define VTR_PLC_CONN_MTU 1:0

// PAGES
`define VTR_PLC_VPN_W 52
`define VTR_PLC_FRAME_W 52

// FENCE ENTRY BURST CODE FOR A PACKET WHOSE WALK FAILED ON THE HOST
`define VTR_PLC_BURSTS_ERROR 2'd3

// COMMANDS
`define VTR_PLC_CMD_W 2
`define VTR_PLC_CMD_REGISTER 2'd0
`define VTR_PLC_CMD_DEREGISTER 2'd1
`define VTR_PLC_CMD_CONN 2'd2
`define VTR_PLC_ST_W 4
`define VTR_PLC_ST_OK 4'd0
`define VTR_PLC_ST_NOT_FOUND 4'd3
`define VTR_PLC_ST_REGION_BUSY 4'd6

`endif
