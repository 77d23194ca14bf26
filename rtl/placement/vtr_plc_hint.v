// Look-ahead translation from parser hints: probe the cache and start a walk on a miss.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_hint #(
    parameter CONN_W = 12
) (
    input wire clk,
    input wire rst,
    input wire enable,

    input  wire                   s_hint_valid,
    output wire                   s_hint_ready,
    input  wire [     CONN_W-1:0] s_hint_conn,
    input  wire [ `VTR_GEN_W-1:0] s_hint_gen,
    input  wire [ `VTR_KEY_W-1:0] s_hint_key,
    input  wire [`VTR_ADDR_W-1:0] s_hint_vaddr,
    input  wire [           12:0] s_hint_len,

    output wire                      region_re,
    output wire [ `VTR_REGION_W-1:0] region_addr,
    input  wire [`VTR_PLC_REG_W-1:0] region_data,

    output wire                      m_look_valid,
    input  wire                      m_look_ready,
    output wire [ `VTR_REGION_W-1:0] m_look_region,
    output wire [`VTR_PLC_VPN_W-1:0] m_look_vpn,
    input  wire                      s_hit_valid,
    input  wire                      s_hit,

    output wire                      m_walk_valid,
    input  wire                      m_walk_ready,
    output wire [ `VTR_REGION_W-1:0] m_walk_region,
    output wire [`VTR_PLC_VPN_W-1:0] m_walk_vpn,
    output wire [   `VTR_PAGE_W-1:0] m_walk_page,
    output wire [              63:0] m_walk_base,
    output wire [              57:0] m_walk_table,

    input wire                     dereg_active,
    input wire [`VTR_REGION_W-1:0] dereg_region
);

  function [`VTR_PLC_VPN_W-1:0] vpn_of(input [63:0] address, input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_LOOK = 3'd2;
  localparam [2:0] ST_HIT = 3'd3;
  localparam [2:0] ST_WALK = 3'd4;

  reg  [               2:0] state_reg;
  reg  [    `VTR_KEY_W-1:0] key_reg;
  reg  [   `VTR_ADDR_W-1:0] vaddr_reg;
  reg  [`VTR_PLC_REG_W-1:0] entry_reg;
  wire                      hint_fire;
  wire                      usable;

  assign s_hint_ready = enable && (state_reg == ST_IDLE);
  assign hint_fire = s_hint_valid && s_hint_ready;
  assign region_re = hint_fire;
  assign region_addr = s_hint_key[`VTR_KEY_INDEX];

  // A hint only starts work; every access is checked again at admission.
  assign usable = region_data[`VTR_PLC_REG_VALID] && (region_data[`VTR_PLC_REG_KEY] == key_reg) &&
      !(dereg_active && (key_reg[`VTR_KEY_INDEX] == dereg_region)) &&
      (vaddr_reg >= region_data[`VTR_PLC_REG_BASE]) &&
      ({1'b0, vaddr_reg} < region_data[`VTR_PLC_REG_END]);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (hint_fire) begin
            state_reg <= ST_READ;
          end
        end
        ST_READ: begin
          state_reg <= usable ? ST_LOOK : ST_IDLE;
        end
        ST_LOOK: begin
          if (m_look_ready) begin
            state_reg <= ST_HIT;
          end
        end
        ST_HIT: begin
          if (s_hit_valid) begin
            state_reg <= s_hit ? ST_IDLE : ST_WALK;
          end
        end
        default: begin
          if (m_walk_ready) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (hint_fire) begin
      key_reg   <= s_hint_key;
      vaddr_reg <= s_hint_vaddr;
    end
    if (state_reg == ST_READ) begin
      entry_reg <= region_data;
    end
  end

  assign m_look_valid  = (state_reg == ST_LOOK);
  assign m_look_region = key_reg[`VTR_KEY_INDEX];
  assign m_look_vpn    = vpn_of(vaddr_reg, entry_reg[`VTR_PLC_REG_PAGE]);
  assign m_walk_valid  = (state_reg == ST_WALK);
  assign m_walk_region = key_reg[`VTR_KEY_INDEX];
  assign m_walk_vpn    = m_look_vpn;
  assign m_walk_page   = entry_reg[`VTR_PLC_REG_PAGE];
  assign m_walk_base   = entry_reg[`VTR_PLC_REG_BASE];
  assign m_walk_table  = entry_reg[`VTR_PLC_REG_TABLE];

  wire [CONN_W+`VTR_GEN_W+13-1:0] unused_hint;
  assign unused_hint = {s_hint_conn, s_hint_gen, s_hint_len};

endmodule
