// APB4 driver, register helpers and commands

localparam int REG_ID = 'h0000;
localparam int REG_VERSION = 'h0004;
localparam int REG_BUILD_SIZES = 'h0008;
localparam int REG_BUILD_FEATURES = 'h000C;
localparam int REG_STATUS = 'h0010;
localparam int REG_CTRL = 'h0014;
localparam int REG_IRQ_STATUS = 'h0020;
localparam int REG_IRQ_ENABLE = 'h0024;
localparam int REG_LEN_ERROR_COUNT = 'h0040;
localparam int REG_HEADROOM_FAULT_COUNT = 'h0044;
localparam int REG_DROP_COUNT = 'h0048;
localparam int REG_CMD_ARG0 = 'h0080;
localparam int REG_CMD_ARG1 = 'h0084;
localparam int REG_CMD = 'h0090;
localparam int REG_CMD_STATUS = 'h0094;
localparam int REG_CMD_CPL = 'h0098;

localparam int IRQ_CMD_DONE = 1;
localparam int IRQ_CMD_ERROR = 2;
localparam int IRQ_LEN_ERROR = 4;
localparam int IRQ_HEADROOM_FAULT = 8;

localparam int OP_NOP = 0;
localparam int OP_CREATE = 1;
localparam int OP_MODIFY = 2;

localparam int PORT_CFG_RESET = 'h1400;
localparam int NODE_CFG_STRICT = 'h10000;

function automatic int reg_port_cfg(int port);
  return 'h0100 + 4 * port;
endfunction

function automatic int reg_node_cfg(int port, int cls);
  return 'h0200 + 32 * port + 4 * cls;
endfunction

function automatic int reg_prio(int prio, int offset);
  return 'h0400 + 32 * prio + offset;
endfunction

localparam int PRIO_MAP = 'h00;
localparam int PRIO_PG_LIMIT = 'h04;
localparam int PRIO_XOFF = 'h08;
localparam int PRIO_XON = 'h0C;
localparam int PRIO_HEADROOM = 'h10;

function automatic int reg_pool_size(int pool);
  return 'h0500 + 4 * pool;
endfunction

function automatic int reg_profile_alpha(int profile);
  return 'h0580 + 4 * profile;
endfunction

longint apb_transfers;
longint apb_end_cycle = -1;

function automatic bit is_window(int addr);
  return (addr >= 'h0140 && addr <= 'h017F) || (addr >= 'h0600 && addr <= 'h06FF)
      || (addr >= 'h0800 && addr <= 'h0A3F) || (addr >= 'h0C00 && addr <= 'h0C3F)
      || (addr >= 'h1000 && addr <= 'h1FFF);
endfunction

task automatic reg_write(int addr, int data);
  int rdata;
  bit slverr;
  apb_transfer(1'b1, addr, data, 4'hF, rdata, slverr);
endtask

task automatic reg_read(int addr, output int data);
  bit slverr;
  apb_transfer(1'b0, addr, 0, 4'h0, data, slverr);
  if (slverr) tb_error($sformatf("read of 0x%04h completed with o_pslverr", addr));
endtask

task automatic reg_expect(int addr, int expected, string name);
  int data;
  reg_read(addr, data);
  if (data !== expected) tb_error($sformatf("%s reads 0x%08h, expected 0x%08h", name, data, expected));
endtask

// Commands
int cmd_outstanding;
int cmd_tag;
int cmd_arg0_value;
int cmd_arg1_value;
int cmd_completions;
int cmd_failures;

// Bodies of apb_transfer and cmd_collect
class apb_bodies;
  // One transfer, started right after a clock edge. The setup phase is the next
  // cycle, and the call returns at the edge that ends the access phase.
  static task apb_transfer(bit write, int addr, int data, logic [3:0] strb, output int rdata,
                           output bit slverr);
    int access_cycles = 0;

    // A transfer that follows another one at the same edge would set psel twice
    // in one time step, which one simulator resolves wrongly, so we leave one
    // idle cycle between transfers
    if (apb_end_cycle == cycle) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 16'(addr);
    pwdata <= write ? data : 32'(next_random(RNG_TEST));
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'(next_random(RNG_TEST));
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      access_cycles++;
      if (!rst_n) fail("reset during an APB transfer");
      if (access_cycles > 1000) fail($sformatf("APB transfer to 0x%04h never ended", addr));
    end while (pready !== 1'b1);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_end_cycle = cycle;
    apb_transfers++;

    rdata = prdata;
    slverr = pslverr;
    if ($isunknown(pslverr)) tb_error($sformatf("o_pslverr unknown on the transfer to 0x%04h", addr));
    if (!write && $isunknown(prdata)) tb_error($sformatf("o_prdata unknown on the read of 0x%04h", addr));
    if (slverr && prdata !== '0) tb_error($sformatf("o_prdata not zero with o_pslverr on 0x%04h", addr));

    // A register of the register block has exactly one wait state, a window at
    // least two
    if (is_window(addr) && addr[1:0] == 2'b00 && !(write && strb != 4'hF)) begin
      if (access_cycles < 3)
        tb_error($sformatf("access phase to window 0x%04h took %0d cycles, expected 3 or more", addr,
                           access_cycles));
    end else if (access_cycles != 2) begin
      tb_error($sformatf("access phase to 0x%04h took %0d cycles, expected 2", addr, access_cycles));
    end

    if (write) void'(gm_apb_write(cycle, addr, data, int'(strb), int'(slverr)));
    else if (addr == REG_CMD_CPL && !slverr && rdata[31]) void'(gm_cmd_cpl(cycle, rdata));
  endtask

  static task cmd_collect(int keep_outstanding);
    int status;
    int cpl;
    int waited = 0;

    while (cmd_outstanding > keep_outstanding) begin
      reg_read(REG_CMD_STATUS, status);
      if (status[12:8] == 0) begin
        if (++waited > 100000) fail("commands never completed");
        continue;
      end
      repeat (status[12:8]) begin
        reg_read(REG_CMD_CPL, cpl);
        if (!cpl[31]) begin
          tb_error("CMD_CPL without VALID while CMD_STATUS.CPL was not zero");
          break;
        end
        cmd_outstanding--;
        cmd_completions++;
        if (cpl[3:0] != 0) cmd_failures++;
      end
    end
  endtask
endclass

task automatic apb_transfer(bit write, int addr, int data, logic [3:0] strb, output int rdata,
                            output bit slverr);
  apb_bodies::apb_transfer(write, addr, data, strb, rdata, slverr);
endtask

task automatic cmd_collect(int keep_outstanding);
  apb_bodies::cmd_collect(keep_outstanding);
endtask

task automatic cmd_push(int opcode, int arg0, int arg1);
  if (cmd_outstanding >= 8) cmd_collect(4);
  if (arg0 != cmd_arg0_value) reg_write(REG_CMD_ARG0, arg0);
  if (arg1 != cmd_arg1_value) reg_write(REG_CMD_ARG1, arg1);
  cmd_arg0_value = arg0;
  cmd_arg1_value = arg1;
  reg_write(REG_CMD, opcode | (cmd_tag & 'hFF) << 8);
  cover_command(opcode, arg0, arg1);
  cmd_tag++;
  cmd_outstanding++;
endtask

task automatic create_queue(int qid, int port, int cls, int quantum = MTU_BYTES, int profile = 0);
  queue_port[qid] = port;
  queue_class[qid] = cls;
  cmd_push(OP_CREATE, qid | port << 16 | cls << 24, quantum | profile << 16);
endtask

task automatic wait_init_done();
  int status;
  do begin
    reg_read(REG_STATUS, status);
  end while (!status[0]);
endtask

// Global and port enables, then the queues of the test
task automatic enable_ports(logic [NUM_PORTS-1:0] ports);
  reg_write(REG_CTRL, 1);
  for (int port = 0; port < NUM_PORTS; port++)
    if (ports[port]) reg_write(reg_port_cfg(port), PORT_CFG_RESET | 1);
endtask
