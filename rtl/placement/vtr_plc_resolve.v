// Translation of the first and last page of one access, through the cache or a walk.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_resolve (
    input wire clk,
    input wire rst,

    // ACCESS
    input  wire                        start,        // one cycle, only when idle
    input  wire [   `VTR_REGION_W-1:0] region,
    input  wire [     `VTR_PAGE_W-1:0] page,
    input  wire [                63:0] base,
    input  wire [                57:0] table_base,
    input  wire [  `VTR_PLC_VPN_W-1:0] vpn_first,
    input  wire [  `VTR_PLC_VPN_W-1:0] vpn_last,
    output wire                        idle,
    output wire                        done,         // one cycle
    output wire                        ok,
    output wire                        error,        // a walk returned a host error
    output wire [`VTR_PLC_FRAME_W-1:0] frame_first,
    output wire [`VTR_PLC_FRAME_W-1:0] frame_last,

    // CACHE CLIENT
    output wire                        m_look_valid,
    input  wire                        m_look_ready,
    output wire [   `VTR_REGION_W-1:0] m_look_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_look_vpn,
    input  wire                        s_hit_valid,
    input  wire                        s_hit,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_hit_frame,

    // WALKER CLIENT
    output wire                        m_walk_valid,
    input  wire                        m_walk_ready,
    output wire [   `VTR_REGION_W-1:0] m_walk_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_walk_vpn,
    output wire [     `VTR_PAGE_W-1:0] m_walk_page,
    output wire [                63:0] m_walk_base,
    output wire [                57:0] m_walk_table,
    input  wire                        s_done_valid,
    input  wire [   `VTR_REGION_W-1:0] s_done_region,
    input  wire [  `VTR_PLC_VPN_W-1:0] s_done_vpn,
    input  wire                        s_done_ok,
    input  wire                        s_done_error,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_done_frame
);

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOK = 3'd1;
  localparam [2:0] ST_HIT = 3'd2;
  localparam [2:0] ST_WALK = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  reg  [                 2:0] state_reg;
  reg                         second_reg;  // working on the last page
  reg                         ok_reg;
  reg  [   `VTR_REGION_W-1:0] region_reg;
  reg  [     `VTR_PAGE_W-1:0] page_reg;
  reg  [                63:0] base_reg;
  reg  [                57:0] table_reg;
  reg  [  `VTR_PLC_VPN_W-1:0] vpn_first_reg;
  reg  [  `VTR_PLC_VPN_W-1:0] vpn_last_reg;
  reg  [`VTR_PLC_FRAME_W-1:0] frame_first_reg;
  reg  [`VTR_PLC_FRAME_W-1:0] frame_last_reg;
  wire [  `VTR_PLC_VPN_W-1:0] vpn;
  wire                        two_pages;
  wire                        result_valid;
  wire                        result_ok;
  wire                        result_error;
  reg                         error_reg;
  wire [`VTR_PLC_FRAME_W-1:0] result_frame;
  wire                        walk_match;

  assign vpn = second_reg ? vpn_last_reg : vpn_first_reg;
  assign two_pages = (vpn_first_reg != vpn_last_reg);
  assign walk_match = s_done_valid && (s_done_region == region_reg) && (s_done_vpn == vpn);

  // A walk result is watched from the lookup on, so a walk that finishes
  // between the miss and the walk request is never missed.
  reg seen_reg;
  reg seen_ok_reg;
  reg seen_error_reg;
  reg [`VTR_PLC_FRAME_W-1:0] seen_frame_reg;

  assign result_valid = ((state_reg == ST_HIT) && s_hit_valid && s_hit) ||
      ((state_reg == ST_WAIT) && (walk_match || seen_reg));
  assign result_ok = (state_reg == ST_HIT) ? 1'b1 : (walk_match ? s_done_ok : seen_ok_reg);
  assign result_error = (state_reg == ST_WAIT) && (walk_match ? s_done_error : seen_error_reg);
  assign result_frame = (state_reg == ST_HIT) ? s_hit_frame :
      (walk_match ? s_done_frame : seen_frame_reg);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_LOOK;
          end
        end
        ST_LOOK: begin
          if (m_look_ready) begin
            state_reg <= ST_HIT;
          end
        end
        ST_HIT: begin
          if (s_hit_valid) begin
            state_reg <= s_hit ? ST_LOOK : ST_WALK;
            if (s_hit && (second_reg || !two_pages)) begin
              state_reg <= ST_DONE;
            end
          end
        end
        ST_WALK: begin
          if (m_walk_ready) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (walk_match || seen_reg) begin
            state_reg <= ST_LOOK;
            if (!result_ok || second_reg || !two_pages) begin
              state_reg <= ST_DONE;
            end
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && (state_reg == ST_IDLE)) begin
      region_reg    <= region;
      page_reg      <= page;
      base_reg      <= base;
      table_reg     <= table_base;
      vpn_first_reg <= vpn_first;
      vpn_last_reg  <= vpn_last;
      second_reg    <= 1'b0;
      ok_reg        <= 1'b1;
      error_reg     <= 1'b0;
    end
    if (result_valid) begin
      second_reg <= 1'b1;
      ok_reg     <= ok_reg && result_ok;
      error_reg  <= error_reg || result_error;
      if (!second_reg) begin
        frame_first_reg <= result_frame;
      end
      frame_last_reg <= result_frame;
    end
    if ((state_reg == ST_LOOK) || (state_reg == ST_IDLE) || result_valid) begin
      seen_reg <= 1'b0;
    end else if (walk_match) begin
      seen_reg       <= 1'b1;
      seen_ok_reg    <= s_done_ok;
      seen_error_reg <= s_done_error;
      seen_frame_reg <= s_done_frame;
    end
  end

  assign idle          = (state_reg == ST_IDLE);
  assign done          = (state_reg == ST_DONE);
  assign ok            = ok_reg;
  assign error         = error_reg;
  assign frame_first   = frame_first_reg;
  assign frame_last    = frame_last_reg;

  assign m_look_valid  = (state_reg == ST_LOOK);
  assign m_look_region = region_reg;
  assign m_look_vpn    = vpn;

  assign m_walk_valid  = (state_reg == ST_WALK);
  assign m_walk_region = region_reg;
  assign m_walk_vpn    = vpn;
  assign m_walk_page   = page_reg;
  assign m_walk_base   = base_reg;
  assign m_walk_table  = table_reg;

endmodule
