// AXI4-Lite master with register, command and doorbell tasks.
module vtr_axil_drv #(
    parameter int SALT = 1,
    parameter int TIMEOUT_CYCLES = 20000,
    parameter int COMMAND_TIMEOUT_CYCLES = 2000000
) (
    input logic clk,
    input logic rst,

    output logic [15:0] m_axil_awaddr,
    output logic [ 2:0] m_axil_awprot,
    output logic        m_axil_awvalid,
    input  logic        m_axil_awready,
    output logic [31:0] m_axil_wdata,
    output logic [ 3:0] m_axil_wstrb,
    output logic        m_axil_wvalid,
    input  logic        m_axil_wready,
    input  logic [ 1:0] m_axil_bresp,
    input  logic        m_axil_bvalid,
    output logic        m_axil_bready,
    output logic [15:0] m_axil_araddr,
    output logic [ 2:0] m_axil_arprot,
    output logic        m_axil_arvalid,
    input  logic        m_axil_arready,
    input  logic [31:0] m_axil_rdata,
    input  logic [ 1:0] m_axil_rresp,
    input  logic        m_axil_rvalid,
    output logic        m_axil_rready
);
  import vtr_dv_pkg::*;

  int delay_percent = 30;  // chance of an idle cycle before each step
  int errors;
  bit aborted;  // the last access was cut by a reset
  int writes;
  int reads;

  vtr_rng rng;

  initial begin
    rng = new(plusarg_seed(), 64'(SALT) + 64'hD41);
    m_axil_awvalid = 1'b0;
    m_axil_wvalid = 1'b0;
    m_axil_bready = 1'b0;
    m_axil_arvalid = 1'b0;
    m_axil_rready = 1'b0;
    m_axil_awprot = 3'b000;
    m_axil_arprot = 3'b000;
  end

  function automatic void fail(string message);
    errors++;
    $display("FAIL %m at %0t: %s", $time, message);
  endfunction

  task automatic idle_cycles();
    while (rng.percent(unsigned'(delay_percent))) @(posedge clk);
  endtask

  // ==========================================================================
  // ACCESSES
  // ==========================================================================

  // Each access starts with a drive in the current cycle, so a caller that has
  // just released reset gets its access into the first cycle after it. The
  // port is reset with the block, so an access that meets a reset is dropped
  // at the first edge of the reset and reported through aborted.
  //
  // One server process a channel drives the port, and write and read only
  // queue the access and wait for their ticket. Verilator copies a task into
  // every place that calls it, and with every top-level test in one bench the
  // copies of the handshake made the compile several times larger.
  //
  // A caller waits on the served count alone and compares its ticket in the
  // loop. Verilator keeps a local named in a wait condition as one static
  // copy, so concurrent callers took each other's tickets and responses.
  //
  // A server drops its outputs at the top of its loop, before the next access
  // drives them in the same cycle. Verilator applies one process's
  // nonblocking assignments to a signal in source order, not in the order
  // they ran, so a drop placed after the access overrode the next drive.
  typedef struct {
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } access_t;

  access_t write_queue[$];
  access_t read_queue[$];
  int write_tickets;  // accesses queued and served on each channel
  int write_served;
  int read_tickets;
  int read_served;
  bit [1:0] write_resp[int];
  bit write_aborted[int];
  bit [1:0] read_resp[int];
  bit [31:0] read_data[int];
  bit read_aborted[int];

  task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                       output bit [1:0] resp);
    access_t access;
    int ticket;
    access.addr = addr;
    access.data = data;
    access.strb = strb;
    ticket = write_tickets;
    write_queue.push_back(access);
    write_tickets++;
    while (write_served <= ticket) @(write_served);
    resp = write_resp[ticket];
    aborted = write_aborted[ticket];
    write_resp.delete(ticket);
    write_aborted.delete(ticket);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    access_t access;
    int ticket;
    access.addr = addr;
    access.data = '0;
    access.strb = '0;
    ticket = read_tickets;
    read_queue.push_back(access);
    read_tickets++;
    while (read_served <= ticket) @(read_served);
    data = read_data[ticket];
    resp = read_resp[ticket];
    aborted = read_aborted[ticket];
    read_data.delete(ticket);
    read_resp.delete(ticket);
    read_aborted.delete(ticket);
  endtask

  // WRITE CHANNEL SERVER
  initial begin
    forever begin
      access_t access;
      int order;
      int waited;
      bit aw_done;
      bit w_done;
      bit cut;
      bit [1:0] resp;
      m_axil_awvalid <= 1'b0;
      m_axil_wvalid  <= 1'b0;
      m_axil_bready  <= 1'b0;
      wait (write_tickets > write_served);
      access = write_queue.pop_front();
      cut = 0;
      resp = RESP_OKAY;
      order = rng.range(0, 2);
      m_axil_awaddr <= access.addr;
      m_axil_wdata  <= access.data;
      m_axil_wstrb  <= access.strb;
      if (order != 2) m_axil_awvalid <= 1'b1;
      if (order != 1) m_axil_wvalid <= 1'b1;
      aw_done = 0;
      w_done  = 0;
      waited  = 0;
      while (!(aw_done && w_done)) begin
        @(posedge clk);
        if (rst) begin
          cut = 1;
          break;
        end
        if (m_axil_awvalid && m_axil_awready) begin
          aw_done = 1;
          m_axil_awvalid <= 1'b0;
        end
        if (m_axil_wvalid && m_axil_wready) begin
          w_done = 1;
          m_axil_wvalid <= 1'b0;
        end
        if (!aw_done && !m_axil_awvalid) m_axil_awvalid <= 1'b1;
        if (!w_done && !m_axil_wvalid) m_axil_wvalid <= 1'b1;
        if (++waited > TIMEOUT_CYCLES) begin
          fail($sformatf("write of %h was not accepted", access.addr));
          cut = 1;
          break;
        end
      end
      if (!cut) begin
        if (rng.percent(50)) idle_cycles();
        m_axil_bready <= 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          if (rst) begin
            cut = 1;
            break;
          end
          if (++waited > TIMEOUT_CYCLES) begin
            fail($sformatf("write of %h got no response", access.addr));
            cut = 1;
            break;
          end
        end while (!(m_axil_bvalid && m_axil_bready));
        resp = m_axil_bresp;
      end
      if (cut) resp = RESP_DECERR;
      writes++;
      write_resp[write_served] = resp;
      write_aborted[write_served] = cut;
      write_served++;
    end
  end

  // READ CHANNEL SERVER
  initial begin
    forever begin
      access_t access;
      int waited;
      bit cut;
      bit [31:0] data;
      bit [1:0] resp;
      m_axil_arvalid <= 1'b0;
      m_axil_rready  <= 1'b0;
      wait (read_tickets > read_served);
      access = read_queue.pop_front();
      cut = 0;
      data = '0;
      resp = RESP_OKAY;
      m_axil_araddr  <= access.addr;
      m_axil_arvalid <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        if (rst) begin
          cut = 1;
          break;
        end
        if (++waited > TIMEOUT_CYCLES) begin
          fail($sformatf("read of %h was not accepted", access.addr));
          cut = 1;
          break;
        end
      end while (!(m_axil_arvalid && m_axil_arready));
      if (!cut) begin
        m_axil_arvalid <= 1'b0;
        if (rng.percent(50)) idle_cycles();
        m_axil_rready <= 1'b1;
        waited = 0;
        do begin
          @(posedge clk);
          if (rst) begin
            cut = 1;
            break;
          end
          if (++waited > TIMEOUT_CYCLES) begin
            fail($sformatf("read of %h got no data", access.addr));
            cut = 1;
            break;
          end
        end while (!(m_axil_rvalid && m_axil_rready));
        data = m_axil_rdata;
        resp = m_axil_rresp;
      end
      if (cut) resp = RESP_DECERR;
      reads++;
      read_data[read_served] = data;
      read_resp[read_served] = resp;
      read_aborted[read_served] = cut;
      read_served++;
    end
  end

  // ==========================================================================
  // CHECKED ACCESSES
  // ==========================================================================

  task automatic write_expect(input bit [15:0] addr, input bit [31:0] data,
                              input bit [1:0] expected);
    bit [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (!aborted && resp != expected)
      fail($sformatf("write of %h to %h answered %0d, expected %0d", data, addr, resp, expected));
  endtask

  task automatic write_reg(input bit [15:0] addr, input bit [31:0] data);
    write_expect(addr, data, RESP_OKAY);
  endtask

  task automatic read_reg(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (!aborted && resp != RESP_OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic read_expect(input bit [15:0] addr, input bit [31:0] expected,
                             input bit [31:0] mask);
    bit [31:0] data;
    read_reg(addr, data);
    if (!aborted && (data & mask) != (expected & mask))
      fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, expected, mask
           ));
  endtask

  // A 48-bit counter, low word first so the high word is the held copy
  task automatic read_counter(input bit [15:0] addr, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    read_reg(addr, low);
    read_reg(addr + 16'd4, high);
    value = {16'h0, high[15:0], low};
  endtask

  // ==========================================================================
  // COMMANDS AND DOORBELLS
  // ==========================================================================

  // Writes the arguments and the opcode, waits for busy to clear, and returns
  // the error code and the results. Status is 8'hFF when the opcode write
  // itself was refused.
  task automatic command(input bit [7:0] opcode, input cmd_args_t args, input int arg_count,
                         output bit [7:0] status, output cmd_results_t results);
    bit [1:0] resp;
    bit [31:0] value;
    int waited;
    status = 8'hFF;
    foreach (results[index]) results[index] = '0;
    for (int index = 0; index < arg_count; index++)
      write_reg(REG_CMD_ARG0 + 16'(4 * index), args[index]);
    write(REG_CMD_OPCODE, {24'h0, opcode}, 4'hF, resp);
    if (aborted || resp != RESP_OKAY) return;
    waited = 0;
    do begin
      read_reg(REG_CMD_STATUS, value);
      if (aborted) return;
      if (++waited > COMMAND_TIMEOUT_CYCLES / 8) begin
        fail($sformatf("command %h stayed busy", opcode));
        return;
      end
    end while (value[31]);
    if (value[15:8] != opcode)
      fail($sformatf("CMD_STATUS names opcode %h after command %h", value[15:8], opcode));
    status = value[7:0];
    for (int index = 0; index < 8; index++) read_reg(REG_CMD_RES0 + 16'(4 * index), results[index]);
  endtask

  task automatic command_expect(input bit [7:0] opcode, input cmd_args_t args, input int arg_count,
                                input bit [7:0] expected, output cmd_results_t results);
    bit [7:0] status;
    command(opcode, args, arg_count, status, results);
    if (!aborted && status != expected)
      fail($sformatf("command %h returned error %0d, expected %0d", opcode, status, expected));
  endtask

  task automatic sq_doorbell(input int conn, input int producer);
    write_reg(REG_SQ_DOORBELL, {12'(conn), 4'h0, 16'(producer)});
  endtask

  task automatic rq_doorbell(input int conn, input int producer);
    write_reg(REG_RQ_DOORBELL, {12'(conn), 4'h0, 16'(producer)});
  endtask

  task automatic cq_doorbell(input int cq, input bit arm, input int consumer);
    write_reg(REG_CQ_DOORBELL, {10'(cq), 1'b0, arm, 4'h0, 16'(consumer)});
  endtask

  // ==========================================================================
  // ASSERTIONS ON THE SLAVE
  // ==========================================================================

  a_known_ready :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {m_axil_awready, m_axil_wready, m_axil_bvalid, m_axil_arready, m_axil_rvalid}
  ))
  else $error("%m: a ready or valid from the slave is unknown");
  a_stable_b :
  assert property (@(posedge clk) disable iff (rst)
      m_axil_bvalid && !m_axil_bready |=> m_axil_bvalid && $stable(
      m_axil_bresp
  ))
  else $error("%m: BVALID dropped or BRESP changed before BREADY");
  a_stable_r :
  assert property (@(posedge clk) disable iff (rst)
      m_axil_rvalid && !m_axil_rready |=> m_axil_rvalid && $stable(
      m_axil_rdata
  ) && $stable(
      m_axil_rresp
  ))
  else $error("%m: RVALID dropped or R changed before RREADY");

endmodule
