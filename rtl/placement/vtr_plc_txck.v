// Transmit payload check and translation for the packet builder.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_txck #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable,

    // REQUESTS FROM THE PACKET BUILDER
    input  wire                   s_txck_valid,
    output wire                   s_txck_ready,
    input  wire [     CONN_W-1:0] s_txck_conn,
    input  wire [ `VTR_GEN_W-1:0] s_txck_gen,
    input  wire [ `VTR_KEY_W-1:0] s_txck_key,
    input  wire [`VTR_ADDR_W-1:0] s_txck_vaddr,
    input  wire [           12:0] s_txck_len,
    input  wire                   s_txck_remote,
    output wire                   m_txck_valid,
    input  wire                   m_txck_ready,
    output wire                   m_txck_ok,
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr,
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr_next,
    output wire [`VTR_PAGE_W-1:0] m_txck_page,

    // TABLES
    output wire                       conn_re,
    output wire [         CONN_W-1:0] conn_addr,
    input  wire [`VTR_PLC_CONN_W-1:0] conn_data,
    output wire                       region_re,
    output wire [  `VTR_REGION_W-1:0] region_addr,
    input  wire [ `VTR_PLC_REG_W-1:0] region_data,

    // TRANSLATION
    output wire                        resolve_start,
    output wire [   `VTR_REGION_W-1:0] resolve_region,
    output wire [     `VTR_PAGE_W-1:0] resolve_page,
    output wire [                63:0] resolve_base,
    output wire [                57:0] resolve_table,
    output wire [  `VTR_PLC_VPN_W-1:0] resolve_vpn_first,
    output wire [  `VTR_PLC_VPN_W-1:0] resolve_vpn_last,
    input  wire                        resolve_done,
    input  wire                        resolve_ok,
    input  wire [`VTR_PLC_FRAME_W-1:0] resolve_frame_first,
    input  wire [`VTR_PLC_FRAME_W-1:0] resolve_frame_last,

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

  function [63:0] mask_of(input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: mask_of = 64'h0000_0000_0000_FFFF;
      `VTR_PAGE_2M:  mask_of = 64'h0000_0000_001F_FFFF;
      default:       mask_of = 64'h0000_0000_0000_0FFF;
    endcase
  endfunction

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_BOUNDS = 3'd3;
  localparam [2:0] ST_XLAT = 3'd4;
  localparam [2:0] ST_ANSWER = 3'd5;

  reg  [               2:0] state_reg;
  reg  [    `VTR_KEY_W-1:0] key_reg;
  reg  [   `VTR_ADDR_W-1:0] vaddr_reg;
  reg  [              12:0] len_reg;
  reg                       remote_reg;
  reg  [`VTR_PLC_REG_W-1:0] entry_reg;
  reg                       fault_reg;
  reg  [     `VTR_ADDR_W:0] end_reg;
  reg  [`VTR_PLC_VPN_W-1:0] vpn_first_reg;
  reg  [`VTR_PLC_VPN_W-1:0] vpn_last_reg;
  reg                       ok_reg;
  reg  [   `VTR_ADDR_W-1:0] paddr_reg;
  reg  [   `VTR_ADDR_W-1:0] paddr_next_reg;
  wire                      req_fire;
  wire [    `VTR_ACC_W-1:0] right;
  wire [              63:0] page_mask;
  wire                      empty;

  assign s_txck_ready = enable && (state_reg == ST_IDLE);
  assign req_fire = s_txck_valid && s_txck_ready;
  assign conn_re = req_fire;
  assign conn_addr = s_txck_conn;
  assign region_re = req_fire;
  assign region_addr = s_txck_key[`VTR_KEY_INDEX];
  assign right = remote_reg ? (4'd1 << `VTR_ACC_REMOTE_READ) : (4'd1 << `VTR_ACC_LOCAL_READ);
  assign page_mask = mask_of(entry_reg[`VTR_PLC_REG_PAGE]);
  assign empty = (len_reg == 13'd0);

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (req_fire) begin
            state_reg <= ST_READ;
          end
        end
        ST_READ: begin
          state_reg <= ST_CHECK;
        end
        ST_CHECK: begin
          state_reg <= ST_BOUNDS;
        end
        ST_BOUNDS: begin
          state_reg <= (fault_reg || empty ||
                        (vaddr_reg < entry_reg[`VTR_PLC_REG_BASE]) ||
                        (end_reg > entry_reg[`VTR_PLC_REG_END])) ? ST_ANSWER : ST_XLAT;
        end
        ST_XLAT: begin
          if (resolve_done) begin
            state_reg <= ST_ANSWER;
          end
        end
        default: begin
          if (m_txck_ready) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      key_reg    <= s_txck_key;
      vaddr_reg  <= s_txck_vaddr;
      len_reg    <= s_txck_len;
      remote_reg <= s_txck_remote;
    end
    if (state_reg == ST_READ) begin
      entry_reg <= region_data;
      fault_reg <= !region_data[`VTR_PLC_REG_VALID] ||
          (region_data[`VTR_PLC_REG_KEY] != key_reg) ||
          (region_data[`VTR_PLC_REG_PD] != conn_data[`VTR_PLC_CONN_PD]) ||
          (dereg_active && (key_reg[`VTR_KEY_INDEX] == dereg_region));
      end_reg <= {1'b0, vaddr_reg} + {52'd0, len_reg};
    end
    if (state_reg == ST_CHECK) begin
      fault_reg     <= fault_reg || ((entry_reg[`VTR_PLC_REG_RIGHTS] & right) == 4'd0);
      vpn_first_reg <= vpn_of(vaddr_reg, entry_reg[`VTR_PLC_REG_PAGE]);
      vpn_last_reg  <= vpn_of(end_reg[63:0] - 64'd1, entry_reg[`VTR_PLC_REG_PAGE]);
    end
    if (state_reg == ST_BOUNDS) begin
      ok_reg         <= empty;
      paddr_reg      <= 64'd0;
      paddr_next_reg <= 64'd0;
    end
    if ((state_reg == ST_XLAT) && resolve_done) begin
      ok_reg <= resolve_ok;
      paddr_reg <= ({resolve_frame_first, 12'd0} & ~page_mask) | (vaddr_reg & page_mask);
      paddr_next_reg <= (vpn_first_reg != vpn_last_reg) ?
          ({resolve_frame_last, 12'd0} & ~page_mask) : 64'd0;
    end
  end

  assign resolve_start     = (state_reg == ST_BOUNDS) && !fault_reg && !empty &&
      (vaddr_reg >= entry_reg[`VTR_PLC_REG_BASE]) && (end_reg <= entry_reg[`VTR_PLC_REG_END]);
  assign resolve_region = key_reg[`VTR_KEY_INDEX];
  assign resolve_page = entry_reg[`VTR_PLC_REG_PAGE];
  assign resolve_base = entry_reg[`VTR_PLC_REG_BASE];
  assign resolve_table = entry_reg[`VTR_PLC_REG_TABLE];
  assign resolve_vpn_first = vpn_first_reg;
  assign resolve_vpn_last = vpn_last_reg;

  assign m_txck_valid = (state_reg == ST_ANSWER);
  assign m_txck_ok = ok_reg;
  assign m_txck_paddr = paddr_reg;
  assign m_txck_paddr_next = paddr_next_reg;
  assign m_txck_page = entry_reg[`VTR_PLC_REG_PAGE];

  wire [`VTR_GEN_W-1:0] unused_gen;
  assign unused_gen = s_txck_gen;

endmodule
