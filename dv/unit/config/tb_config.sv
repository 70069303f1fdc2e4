// Configuration unit testbench

// Responses and status words are checked field by field
/* verilator lint_off UNUSEDSIGNAL */

module tb_config #(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 16,
    parameter int unsigned NUM_INSTRUMENTS = 32,
    parameter int unsigned NUM_HANDLES = 64,
    parameter string NAME = "config_random"
);
  import szp_pkg::*;

  localparam logic [15:0] REG_REF_DROP_COUNT = 16'h0604;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned TABLES = 4;
  localparam int unsigned READ_SPAN = 7;

  typedef struct {
    logic [EPOCH_W-1:0] from;
    logic [LIMIT_ENTRY_W-1:0] data;
  } version_t;

  typedef struct {
    int unsigned index;
    logic [EPOCH_W-1:0] epoch;
  } request_t;

  logic clk;
  logic rst = 1'b1;
  logic record_done = 1'b0;
  logic [EPOCH_W-1:0] epoch;
  logic [ANOMALY_W-1:0] anomaly = '0;
  logic [31:0] reference_dropped = '0;
  logic [NUM_SESSIONS-1:0][SEQ_W-1:0] order_sequence;
  logic [NUM_SESSIONS-1:0][SEQ_W-1:0] execution_sequence;
  logic units_busy = 1'b0;
  logic commit_pulse;
  logic [EPOCH_FIELD_W-1:0] committed_epoch;
  logic commit_hold = 1'b0;
  logic busy;
  logic irq;
  logic init_busy;

  // Kill unit side, driven by the sequencer
  logic kill_global_state;
  logic [NUM_SESSIONS-1:0] kill_session_state;
  logic kill_account_command;
  logic kill_account_kill;
  logic [$clog2(NUM_ACCOUNTS)-1:0] kill_account_index;
  logic [NUM_SESSIONS-1:0] cancel_on_disconnect;
  logic [NUM_SESSIONS-1:0][15:0] cancel_gap;
  logic [NUM_SESSIONS-1:0] kill_disconnect = '0;
  logic kill_busy = 1'b0;
  logic kill_done = 1'b0;
  logic kill_done_event = 1'b0;
  logic [NUM_SESSIONS-1:0] kill_waiting = '0;
  logic [3:0] kill_accounts_waiting = '0;
  logic kill_account_waiting = 1'b0;
  int account_commands = 0;
  logic last_account_kill;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  szp_axil_if axil (.clk(clk));
  szp_limit_read_if #(.INDEX_W(ACCOUNT_FIELD_W)) account_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(INSTRUMENT_INDEX_W)) instrument_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(SESSION_W)) session_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(1)) static_global_limits (.clk(clk));
  szp_limit_read_if #(.INDEX_W(1)) rate_global_limits (.clk(clk));
  szp_cmd_if instrument_command (.clk(clk));
  szp_readback_if readback (.clk(clk));

  szp_config #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_ACCOUNTS(NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_HANDLES(NUM_HANDLES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .axil(axil),
      .account_limits(account_limits),
      .instrument_limits(instrument_limits),
      .session_limits(session_limits),
      .static_global_limits(static_global_limits),
      .rate_global_limits(rate_global_limits),
      .record_done(record_done),
      .epoch(epoch),
      .commit(commit_pulse),
      .committed_epoch(committed_epoch),
      .commit_hold(commit_hold),
      .instrument_command(instrument_command),
      .readback(readback),
      .anomaly(anomaly),
      .reference_dropped(reference_dropped),
      .order_sequence(order_sequence),
      .execution_sequence(execution_sequence),
      .kill_global_state(kill_global_state),
      .kill_session_state(kill_session_state),
      .kill_account_command(kill_account_command),
      .kill_account_kill(kill_account_kill),
      .kill_account_index(kill_account_index),
      .cancel_on_disconnect(cancel_on_disconnect),
      .cancel_gap(cancel_gap),
      .kill_disconnect(kill_disconnect),
      .kill_busy(kill_busy),
      .kill_done(kill_done),
      .kill_done_event(kill_done_event),
      .kill_waiting(kill_waiting),
      .kill_account_waiting(kill_account_waiting),
      .kill_accounts_waiting(kill_accounts_waiting),
      .units_busy(units_busy),
      .busy(busy),
      .irq(irq),
      .init_busy(init_busy)
  );

  // Shared state
  string test_name;
  int cycle;
  int errors;
  int unsigned checks;
  int unsigned table_reads;

  // Epoch model
  logic [EPOCH_W-1:0] epoch_base;
  int commit_cycles[$];
  logic records_on;
  logic any_record;

  // Limit table model
  version_t versions[TABLES][int][$];
  request_t requests[TABLES][int];
  logic instrument_next_enable = 1'b0;
  int unsigned instrument_next_index;

  logic static_reads[int];
  int read_rate;
  int forced_record;
  int unsigned forced_index[TABLES];

  // Responder models
  logic instrument_respond;
  int instrument_due;
  logic [2:0] instrument_reply_status;
  logic [INSTRUMENT_INDEX_W-1:0] instrument_reply_index;
  logic [1:0] instrument_expect_op;
  logic [INSTRUMENT_ID_W-1:0] instrument_expect_id;
  logic [INSTRUMENT_INDEX_W-1:0] instrument_expect_index;
  int unsigned instrument_requests;
  logic readback_respond;
  int readback_due;
  logic readback_reply_hit;
  logic [LIMIT_ENTRY_W-1:0] readback_reply_data;
  logic [1:0] readback_expect_table;
  logic [31:0] readback_expect_index;
  logic [31:0] readback_expect_key;
  int unsigned readback_requests;

  // Anomaly model
  logic anomalies_on;
  int unsigned anomaly_expected;

  // AXI master options
  logic fast;

  // Cycle of the last limit table write by the staging engine
  int table_write_cycle;

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] random_entry_bits();
    logic [LIMIT_ENTRY_W-1:0] value;
    for (int w = 0; w < LIMIT_ENTRY_W / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic int unsigned depth_of(input int unsigned table_number);
    case (table_number)
      0: return NUM_ACCOUNTS;
      1: return NUM_INSTRUMENTS;
      2: return NUM_SESSIONS;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned stored_width(input int unsigned table_number);
    case (table_number)
      0: return 4 + 5 * NOTIONAL_W;
      1: return $bits(instrument_limits_t);
      2: return 64;
      default: return 96;
    endcase
  endfunction

  // Row that an index reaches: its low address bits, or row 0 of a one-entry table
  function automatic int unsigned row_of(input int unsigned table_number, input int unsigned index);
    if (depth_of(table_number) < 2) return 0;
    return index % depth_of(table_number);
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] stored_part(input int unsigned table_number,
                                                           input logic [LIMIT_ENTRY_W-1:0] value);
    logic [LIMIT_ENTRY_W-1:0] mask;
    mask = (512'd1 << stored_width(table_number)) - 512'd1;
    return value & mask;
  endfunction

  // Epoch a record completing in cycle t takes
  function automatic logic [EPOCH_W-1:0] epoch_at(input int t);
    logic [EPOCH_W-1:0] value;
    value = epoch_base;
    foreach (commit_cycles[k]) if (commit_cycles[k] <= t - int'(COMMIT_DELAY)) value++;
    return value;
  endfunction

  // Epoch of the last commit written before cycle t
  function automatic logic [EPOCH_W-1:0] committed_at(input int t);
    logic [EPOCH_W-1:0] value;
    value = epoch_base;
    foreach (commit_cycles[k]) if (commit_cycles[k] < t) value++;
    return value;
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] model_entry(
      input int unsigned table_number, input int unsigned row, input logic [EPOCH_W-1:0] at_epoch);
    if (!versions[table_number].exists(row)) return '0;
    for (int k = versions[table_number][row].size() - 1; k >= 0; k--) begin
      if (versions[table_number][row][k].from <= at_epoch)
        return versions[table_number][row][k].data;
    end
    return '0;
  endfunction

  // Tick constants for an odd part
  function automatic logic [63:0] odd_inverse(input logic [63:0] odd);
    logic [63:0] x;
    x = odd;
    for (int i = 0; i < 6; i++) x = x * (64'd2 - odd * x);
    return x;
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] instrument_with_ticks(
      input logic [63:0] odd, input logic [63:0] inverse, input logic [63:0] bound);
    instrument_limits_t entry;
    logic [LIMIT_ENTRY_W-1:0] value;
    value = random_entry_bits();
    entry = instrument_limits_t'(value[$bits(instrument_limits_t)-1:0]);
    entry.tick_odd = odd;
    entry.tick_inverse = inverse;
    entry.tick_bound = bound;
    value[$bits(instrument_limits_t)-1:0] = entry;
    return value;
  endfunction

  function automatic logic [LIMIT_ENTRY_W-1:0] random_table_entry(input int unsigned table_number);
    logic [63:0] odd;
    if (table_number != 1) return random_entry_bits();
    case ($urandom_range(
        0, 4
    ))
      0: return instrument_with_ticks(64'd0, random64(), random64());
      1: odd = 64'd1;
      2: odd = 64'hFFFF_FFFF_FFFF_FFFF;
      3: odd = 64'd25;
      default: odd = random64() | 64'd1;
    endcase
    return instrument_with_ticks(odd, odd_inverse(odd), 64'hFFFF_FFFF_FFFF_FFFF / odd);
  endfunction

  // Cycle helpers; the sequencer acts 1 ns after each rising edge
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) next_cycle();
  endtask

  // AXI4-Lite master
  task automatic axi_write(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] response,
                           output int handshake);
    int address_wait, data_wait, n;
    logic done;
    address_wait = fast ? 0 : $urandom_range(0, 2);
    data_wait = fast ? 0 : $urandom_range(0, 2);
    axil.awaddr = address;
    axil.wdata = data;
    axil.wstrb = strobe;
    n = 0;
    done = 1'b0;
    while (!done) begin
      axil.awvalid = n >= address_wait;
      axil.wvalid  = n >= data_wait;
      #1;
      if (axil.awvalid && axil.wvalid && axil.awready) begin
        done = 1'b1;
        handshake = cycle;
      end
      next_cycle();
      n++;
      if (n > 100000) begin
        $display("ERROR write to %h never accepted", address);
        errors++;
        $finish;
      end
    end
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.awaddr = 16'($urandom());
    axil.wdata = $urandom();
    done = 1'b0;
    while (!done) begin
      axil.bready = fast ? 1'b1 : 1'($urandom_range(0, 1));
      #1;
      if (axil.bvalid && axil.bready) begin
        response = axil.bresp;
        done = 1'b1;
      end
      next_cycle();
    end
    axil.bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    int address_wait, n;
    logic done;
    address_wait = fast ? 0 : $urandom_range(0, 2);
    axil.araddr = address;
    n = 0;
    done = 1'b0;
    while (!done) begin
      axil.arvalid = n >= address_wait;
      #1;
      if (axil.arvalid && axil.arready) done = 1'b1;
      next_cycle();
      n++;
    end
    axil.arvalid = 1'b0;
    axil.araddr = 16'($urandom());
    done = 1'b0;
    while (!done) begin
      axil.rready = fast ? 1'b1 : 1'($urandom_range(0, 1));
      #1;
      if (axil.rvalid && axil.rready) begin
        data = axil.rdata;
        response = axil.rresp;
        done = 1'b1;
      end
      next_cycle();
    end
    axil.rready = 1'b0;
  endtask

  task automatic write_expect(input logic [15:0] address, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] response;
    int handshake;
    axi_write(address, data, 4'hF, response, handshake);
    if (response !== expected) begin
      $display("ERROR cycle %0d: write %h to %h answered %b, expected %b", cycle, data, address,
               response, expected);
      errors++;
    end
    checks++;
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    if (response !== expected_response || (response == OKAY && data !== expected)) begin
      $display("ERROR cycle %0d: read %h returned %h/%b, expected %h/%b", cycle, address, data,
               response, expected, expected_response);
      errors++;
    end
    checks++;
  endtask

  task automatic read_value(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    axi_read(address, data, response);
    if (response !== OKAY) begin
      $display("ERROR cycle %0d: read %h answered %b", cycle, address, response);
      errors++;
    end
  endtask

  task automatic commit(output int handshake);
    logic [1:0] response;
    axi_write(REG_COMMIT, $urandom(), 4'hF, response, handshake);
    if (response !== OKAY) begin
      $display("ERROR commit answered %b", response);
      errors++;
    end
  endtask

  // Staging
  task automatic load_stage(input int unsigned table_number, input int unsigned index,
                            input logic [LIMIT_ENTRY_W-1:0] entry);
    write_expect(REG_STAGE_TABLE, table_number, OKAY);
    write_expect(REG_STAGE_INDEX, index, OKAY);
    for (int w = 0; w < 16; w++) write_expect(REG_STAGE_DATA + 16'(4 * w), entry[w*32+:32], OKAY);
  endtask

  task automatic wait_stage(output logic [3:0] error, output int done_cycle);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read_value(REG_STAGE_STATUS, status);
      polls++;
      if (polls > 2000) begin
        $display("ERROR staging never finished");
        errors++;
        $finish;
      end
    end while (status[0]);
    error = status[7:4];
    done_cycle = cycle;
  endtask

  task automatic stage_write(input int unsigned table_number, input int unsigned index,
                             input logic [LIMIT_ENTRY_W-1:0] entry,
                             input logic [3:0] expected_error);
    logic [3:0] error;
    int done_cycle;
    version_t version;
    load_stage(table_number, index, entry);
    write_expect(REG_STAGE_CMD, 32'd1, OKAY);
    wait_stage(error, done_cycle);
    if (error !== expected_error) begin
      $display("ERROR cycle %0d: staging table %0d index %0d error %0d, expected %0d", cycle,
               table_number, index, error, expected_error);
      errors++;
    end
    checks++;
    if (error == 0 && expected_error == 0) begin
      version.from = committed_at(done_cycle) + 1;
      version.data = stored_part(table_number, entry);
      versions[table_number][row_of(table_number, index)].push_back(version);
    end
  endtask

  task automatic stage_read_check(input int unsigned table_number, input int unsigned index);
    logic [3:0] error;
    int done_cycle;
    logic [LIMIT_ENTRY_W-1:0] expected;
    logic [31:0] word;
    write_expect(REG_STAGE_TABLE, table_number, OKAY);
    write_expect(REG_STAGE_INDEX, index, OKAY);
    write_expect(REG_STAGE_CMD, 32'd2, OKAY);
    wait_stage(error, done_cycle);
    if (error != 0) begin
      $display("ERROR staged read of table %0d index %0d failed with %0d", table_number, index,
               error);
      errors++;
    end
    expected = model_entry(table_number, row_of(table_number, index), committed_at(done_cycle));
    for (int w = 0; w < 16; w++) begin
      read_value(REG_STAGE_DATA + 16'(4 * w), word);
      if (word !== expected[w*32+:32]) begin
        $display("ERROR staged read table %0d index %0d word %0d: %h expected %h", table_number,
                 index, w, word, expected[w*32+:32]);
        errors++;
      end
    end
    checks++;
  endtask

  // Per-cycle drive of the pipeline read ports, responders and side inputs
  task automatic drive_cycle();
    int T;
    request_t request;
    logic enable;
    int unsigned index;
    logic [EPOCH_W-1:0] read_epoch;
    logic static_read;

    record_done = records_on && $urandom_range(0, 5) == 0;
    if (record_done) any_record = 1'b1;

    for (int t = 0; t < TABLES; t++) begin
      // The instrument table takes its reads a cycle ahead, so choose the next cycle's read
      // now and present the one chosen last cycle
      int unsigned read_cycle;
      read_cycle = (t == 1) ? cycle + 1 : cycle;
      enable = records_on && !busy && $urandom_range(0, 99) < read_rate;
      index = $urandom_range(0, depth_of(t) - 1);
      if (t == 0 && $urandom_range(0, 9) == 0) index = $urandom_range(0, 65535);
      if (forced_record >= 0 && read_cycle > forced_record
          && read_cycle <= forced_record + int'(READ_SPAN) && !busy) begin
        enable = 1'b1;
        index = forced_index[t];
      end
      if (t == 1) begin
        instrument_limits.ahead_en = enable;
        instrument_limits.ahead_index = INSTRUMENT_INDEX_W'(index);
        enable = instrument_next_enable;
        index = instrument_next_index;
        instrument_next_enable = instrument_limits.ahead_en;
        instrument_next_index = int'(instrument_limits.ahead_index);
      end
      T = cycle - $urandom_range(1, READ_SPAN);
      read_epoch = epoch_at(T);
      if (forced_record >= 0 && cycle > forced_record && cycle <= forced_record + int'(READ_SPAN)
          && enable) begin
        read_epoch = epoch_at(forced_record);
      end
      request = '{index: index, epoch: read_epoch};
      if (enable) requests[t][cycle] = request;
      case (t)
        0: begin
          account_limits.rd_en = enable;
          account_limits.rd_index = ACCOUNT_FIELD_W'(index);
          account_limits.rd_epoch = enable ? read_epoch : random64();
        end
        1: begin
          instrument_limits.rd_en = enable;
          instrument_limits.rd_index = INSTRUMENT_INDEX_W'(index);
          instrument_limits.rd_epoch = enable ? read_epoch : random64();
        end
        2: begin
          session_limits.rd_en = enable;
          session_limits.rd_index = SESSION_W'(index);
          session_limits.rd_epoch = enable ? read_epoch : random64();
        end
        default: begin
          // Share the global read as the static checks and the rate buckets do
          static_read = enable && $urandom_range(0, 1) == 1;
          if (static_read) static_reads[cycle] = 1'b1;
          rate_global_limits.rd_en = enable;
          rate_global_limits.rd_index = 1'($urandom());
          rate_global_limits.rd_epoch = enable ? read_epoch : random64();
          static_global_limits.rd_en = static_read;
          static_global_limits.rd_index = 1'($urandom());
          static_global_limits.rd_epoch = static_read ? read_epoch : random64();
        end
      endcase
    end

    instrument_command.req_ready   = 1'($urandom_range(0, 2) == 0);
    instrument_command.resp_valid  = 1'b0;
    instrument_command.resp_status = 3'($urandom());
    instrument_command.resp_index  = INSTRUMENT_INDEX_W'($urandom());
    if (instrument_respond && cycle >= instrument_due) begin
      instrument_command.resp_valid = 1'b1;
      instrument_command.resp_status = instrument_reply_status;
      instrument_command.resp_index = instrument_reply_index;
      instrument_respond = 1'b0;
    end

    readback.req_ready  = 1'($urandom_range(0, 2) == 0);
    readback.resp_valid = 1'b0;
    readback.resp_hit   = 1'($urandom());
    readback.resp_data  = random_entry_bits();
    if (readback_respond && cycle >= readback_due) begin
      readback.resp_valid = 1'b1;
      readback.resp_hit = readback_reply_hit;
      readback.resp_data = readback_reply_data;
      readback_respond = 1'b0;
    end

    anomaly = '0;
    if (anomalies_on && $urandom_range(0, 30) == 0) anomaly = ANOMALY_W'($urandom_range(1, 127));
  endtask

  // Per-cycle checks, after every input of the cycle has settled
  task automatic check_cycle();
    request_t request;
    logic [LIMIT_ENTRY_W-1:0] expected;
    logic [LIMIT_ENTRY_W-1:0] got;

    if (!rst && !busy && records_on && epoch !== epoch_at(cycle)) begin
      $display("ERROR cycle %0d: epoch %0h, expected %0h", cycle, epoch, epoch_at(cycle));
      errors++;
    end

    if (axil.awvalid && axil.wvalid && axil.awready && axil.awaddr == REG_COMMIT
        && axil.wstrb == 4'hF && !commit_hold) begin
      commit_cycles.push_back(cycle);
    end
    if (axil.awvalid && axil.wvalid && axil.awready && axil.wstrb == 4'hF && !any_record
        && !record_done && (axil.awaddr == REG_EPOCH_LOW || axil.awaddr == REG_EPOCH_HIGH)) begin
      if (axil.awaddr == REG_EPOCH_LOW) epoch_base[31:0] = axil.wdata;
      else epoch_base[63:32] = axil.wdata;
      commit_cycles.delete();
    end

    if (anomaly != '0) begin
      anomaly_expected++;
    end

    if (dut.access_write && (dut.access_request & dut.access_grant) != '0) begin
      table_write_cycle = cycle;
    end

    if (!rst && commit_pulse !== (axil.awvalid && axil.wvalid && axil.awready
        && axil.awaddr == REG_COMMIT && axil.wstrb == 4'hF && !commit_hold)) begin
      $display("ERROR cycle %0d: commit output %b", cycle, commit_pulse);
      errors++;
    end
    if (!rst && !busy && committed_epoch !== EPOCH_FIELD_W'(committed_at(cycle))
        && !(axil.awvalid && axil.wvalid && axil.awready
        && (axil.awaddr == REG_EPOCH_LOW || axil.awaddr == REG_EPOCH_HIGH))) begin
      $display("ERROR cycle %0d: committed epoch %h, expected %h", cycle, committed_epoch,
               committed_at(cycle));
      errors++;
    end

    for (int t = 0; t < TABLES; t++) begin
      if (requests[t].exists(cycle - 2)) begin
        request = requests[t][cycle-2];
        requests[t].delete(cycle - 2);
        expected = model_entry(t, row_of(t, request.index), request.epoch);
        case (t)
          0: got = account_limits.rd_data;
          1: got = instrument_limits.rd_data;
          2: got = session_limits.rd_data;
          default: got = rate_global_limits.rd_data;
        endcase
        table_reads++;
        if (t == TABLES - 1 && static_reads.exists(cycle - 2)) begin
          static_reads.delete(cycle - 2);
          if (static_global_limits.rd_data !== expected) begin
            $display("ERROR cycle %0d: static global read %h, expected %h", cycle,
                     static_global_limits.rd_data[63:0], expected[63:0]);
            errors++;
          end
        end
        if (got !== expected) begin
          $display("ERROR cycle %0d: table %0d index %0d epoch %0h read %h, expected %h", cycle, t,
                   request.index, request.epoch, got[63:0], expected[63:0]);
          errors++;
        end
      end
    end

    if (instrument_command.req_valid && instrument_command.req_ready) begin
      instrument_requests++;
      if (instrument_command.req_op !== instrument_expect_op
          || instrument_command.req_id !== instrument_expect_id
          || instrument_command.req_index !== instrument_expect_index) begin
        $display("ERROR cycle %0d: instrument command fields wrong", cycle);
        errors++;
      end
      instrument_respond = 1'b1;
      instrument_due = cycle + $urandom_range(10, 20);
    end
    if (readback.req_valid && readback.req_ready) begin
      readback_requests++;
      if (readback.req_table !== readback_expect_table || readback.req_index !== readback_expect_index
          || readback.req_key !== readback_expect_key) begin
        $display("ERROR cycle %0d: readback request fields wrong", cycle);
        errors++;
      end
      readback_respond = 1'b1;
      readback_due = cycle + $urandom_range(10, 24);
    end
  endtask

  // Monitor: drive at +1 ns, check at +2 ns
  initial begin
    forever begin
      @(posedge clk);
      if (rst) cycle = 0;
      else cycle++;
      #1;
      drive_cycle();
      #1;
      check_cycle();
    end
  end

  task automatic clear_model();
    epoch_base = '0;
    commit_cycles.delete();
    for (int t = 0; t < TABLES; t++) begin
      versions[t].delete();
      requests[t].delete();
    end
    records_on = 1'b0;
    any_record = 1'b0;
    instrument_respond = 1'b0;
    readback_respond = 1'b0;
    anomaly_expected = 0;
  endtask

  task automatic idle_master();
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.bready  = 1'b0;
    axil.arvalid = 1'b0;
    axil.rready  = 1'b0;
    axil.awaddr  = '0;
    axil.wdata   = '0;
    axil.wstrb   = '0;
    axil.araddr  = '0;
  endtask

  // Reset with the block idle, then wait for the sweep
  // Every table clears one row per cycle, at least two rows each
  function automatic int sweep_length();
    int length;
    length = 2;
    for (int t = 0; t < TABLES; t++) if (int'(depth_of(t)) > length) length = int'(depth_of(t));
    return length;
  endfunction

  task automatic reset_block(input int extra_busy);
    int start;
    int sweep;
    rst = 1'b1;
    clear_model();
    wait_cycles(3);
    rst = 1'b0;
    units_busy = extra_busy != 0;
    start = cycle;
    sweep = 0;
    while (busy) begin
      if (cycle - start == extra_busy) units_busy = 1'b0;
      if (init_busy) sweep++;
      next_cycle();
    end
    if (sweep != sweep_length()) begin
      $display("ERROR sweep lasted %0d cycles, expected %0d", sweep, sweep_length());
      errors++;
    end
    $display("[%0t] reset done, busy for %0d cycles", $time, cycle - start);
  endtask

  // Register map basics
  task automatic test_registers();
    logic [31:0] value;
    $display("[%0t] register access", $time);
    read_expect(REG_ID, ID_VALUE, OKAY);
    read_expect(REG_VERSION, 32'h0001_0000, OKAY);
    read_expect(REG_BUILD, {
                8'($clog2(NUM_HANDLES)),
                8'($clog2(NUM_INSTRUMENTS)),
                8'($clog2(NUM_ACCOUNTS)),
                8'(NUM_SESSIONS)
                }, OKAY);
    read_expect(REG_STATUS, 32'd0, OKAY);
    read_expect(REG_SCRATCH, 32'd0, OKAY);
    value = $urandom();
    write_expect(REG_SCRATCH, value, OKAY);
    read_expect(REG_SCRATCH, value, OKAY);
    begin
      logic [1:0] response;
      int handshake;
      axi_write(REG_SCRATCH, ~value, 4'b0011, response, handshake);
      if (response !== SLVERR) begin
        $display("ERROR partial strobe write answered %b", response);
        errors++;
      end
    end
    read_expect(REG_SCRATCH, value, OKAY);
    write_expect(REG_ID, 32'd1, SLVERR);
    write_expect(16'h0FF0, 32'd1, SLVERR);
    read_expect(16'h0FF0, 32'd0, SLVERR);
    read_expect(REG_ID + 16'd2, ID_VALUE, OKAY);
    read_expect(REG_COMMIT, 32'd0, OKAY);
    read_expect(REG_STAGE_STATUS, 32'd0, OKAY);
    read_expect(REG_KILL_STATUS, 32'd0, OKAY);
    write_expect(REG_KILL_STATUS, 32'd1, SLVERR);
    test_kill_registers();
    reference_dropped = $urandom();
    read_expect(REG_REF_DROP_COUNT, reference_dropped, OKAY);
    write_expect(REG_REF_DROP_COUNT, 32'd0, SLVERR);

    // Session registers
    for (int s = 0; s < 4; s++) begin
      logic [15:0] base;
      base = REG_SESSION_BASE + 16'(s) * REG_SESSION_STRIDE;
      order_sequence[s%NUM_SESSIONS] = $urandom();
      execution_sequence[s%NUM_SESSIONS] = $urandom();
      if (s < int'(NUM_SESSIONS)) begin
        read_expect(base, 32'd0, OKAY);
        read_expect(base + 16'd4, 32'd6, OKAY);
        write_expect(base, 32'hFFFF_FFFF, OKAY);
        read_expect(base, 32'd1, OKAY);
        write_expect(base + 16'd4, 32'd3, OKAY);
        read_expect(base + 16'd4, 32'd6, OKAY);
        write_expect(base + 16'd4, 32'h0001_0040, OKAY);
        read_expect(base + 16'd4, 32'h0000_0040, OKAY);
        read_expect(base + 16'd8, order_sequence[s], OKAY);
        read_expect(base + 16'd12, execution_sequence[s], OKAY);
        write_expect(base + 16'd8, 32'd0, SLVERR);
      end else begin
        read_expect(base, 32'd0, SLVERR);
        write_expect(base, 32'd1, SLVERR);
      end
    end
  endtask

  // Preset the epoch near the 32-bit wrap before any record
  task automatic test_epoch_preset();
    logic [31:0] low;
    $display("[%0t] epoch preset near the 32-bit wrap", $time);
    low = 32'hFFFF_FFF0 + 32'($urandom_range(0, 8));
    write_expect(REG_EPOCH_HIGH, 32'd0, OKAY);
    write_expect(REG_EPOCH_LOW, low, OKAY);
    read_expect(REG_EPOCH_LOW, low, OKAY);
    read_expect(REG_EPOCH_HIGH, 32'd0, OKAY);
    records_on = 1'b1;
    for (int n = 0; n < 200 && !any_record; n++) next_cycle();
    wait_cycles(2);
    if (!any_record) begin
      $display("ERROR no record completed");
      errors++;
    end
    write_expect(REG_EPOCH_LOW, 32'd5, SLVERR);
    read_expect(REG_EPOCH_LOW, low, OKAY);
    read_expect(REG_STATUS, 32'd2, OKAY);
  endtask

  // A commit at every offset around the completion of one record
  task automatic test_commit_offsets();
    int handshake;
    int T;
    logic [EPOCH_W-1:0] epoch_before;
    logic [LIMIT_ENTRY_W-1:0] entry;
    $display("[%0t] commit at every offset around a record completion", $time);
    fast = 1'b1;
    for (int offset = -12; offset <= 4; offset++) begin
      entry = random_table_entry(1);
      stage_write(1, 3 % NUM_INSTRUMENTS, entry, 4'd0);
      stage_write(0, 1, random_table_entry(0), 4'd0);
      stage_write(2, NUM_SESSIONS - 1, random_table_entry(2), 4'd0);
      stage_write(3, 0, random_table_entry(3), 4'd0);
      wait_cycles(2);
      epoch_before  = committed_at(cycle);
      forced_index  = '{1, 3 % NUM_INSTRUMENTS, NUM_SESSIONS - 1, 0};
      forced_record = cycle - offset;
      commit(handshake);
      T = handshake - offset;
      if (T != forced_record) begin
        $display("ERROR commit handshake at %0d, planned %0d", handshake, cycle - offset);
        errors++;
      end
      while (cycle < T + int'(READ_SPAN) + 3) next_cycle();
      if (epoch_at(T) !== epoch_before + ((T >= handshake + int'(COMMIT_DELAY)) ? 1 : 0)) begin
        $display("ERROR model epoch at offset %0d", offset);
        errors++;
      end
      if (offset == -2) begin
        $display("[%0t] commit in the fourth beat: record at %0d takes epoch %0h", $time, T,
                 epoch_at(T));
      end
      forced_record = -100;
      wait_cycles(45);
    end
    fast = 1'b0;
  endtask

  // Staging waits out the hold after a commit
  task automatic test_hold();
    int handshake;
    logic [3:0] error;
    int done_cycle;
    $display("[%0t] staging hold after a commit", $time);
    fast = 1'b1;
    for (int trial = 0; trial < 6; trial++) begin
      logic [LIMIT_ENTRY_W-1:0] entry;
      entry = random_table_entry(trial % 4);
      load_stage(trial % 4, 0, entry);
      commit(handshake);
      write_expect(REG_STAGE_CMD, 32'd1, OKAY);
      wait_stage(error, done_cycle);
      if (error != 0 || done_cycle < handshake + int'(COMMIT_DELAY + STAGING_HOLD)) begin
        $display("ERROR staging finished at %0d with error %0d, commit at %0d", done_cycle, error,
                 handshake);
        errors++;
      end
      begin
        version_t version;
        version.from = committed_at(done_cycle) + 1;
        version.data = stored_part(trial % 4, entry);
        versions[trial%4][0].push_back(version);
      end
      checks++;
    end

    // A commit while a write is busy does not include it. A write stays
    // busy for at least six cycles, so commits 2 to 6 cycles after the
    // command meet every step of the write.
    for (int trial = 0; trial < 40; trial++) begin
      logic [LIMIT_ENTRY_W-1:0] entry;
      int command_cycle;
      logic [1:0] response;
      version_t version;
      entry = random_table_entry(trial % 4);
      load_stage(trial % 4, 0, entry);
      axi_write(REG_STAGE_CMD, 32'd1, 4'hF, response, command_cycle);
      while (cycle < command_cycle + 2 + trial % 5) next_cycle();
      commit(handshake);
      if (handshake != command_cycle + 2 + trial % 5) begin
        $display("ERROR commit at %0d, planned %0d", handshake, command_cycle + 2 + trial % 5);
        errors++;
      end
      wait_stage(error, done_cycle);
      if (error != 0 || done_cycle < handshake + int'(COMMIT_DELAY + STAGING_HOLD)) begin
        $display("ERROR busy staging finished at %0d, commit at %0d", done_cycle, handshake);
        errors++;
      end
      version.from = committed_at(done_cycle) + 1;
      version.data = stored_part(trial % 4, entry);
      versions[trial%4][0].push_back(version);
      wait_cycles(20);
      checks++;
    end
    fast = 1'b0;
  endtask

  // Two writes a set number of cycles apart, with the response channel always ready
  task automatic write_pair(input logic [15:0] first_address, input logic [31:0] first_data,
                            input logic [15:0] second_address, input logic [31:0] second_data,
                            input int gap, output int first_cycle, output int second_cycle);
    axil.bready = 1'b1;
    axil.wstrb = 4'hF;
    axil.awaddr = first_address;
    axil.wdata = first_data;
    axil.awvalid = 1'b1;
    axil.wvalid = 1'b1;
    #1;
    while (!axil.awready) begin
      next_cycle();
      #1;
    end
    first_cycle = cycle;
    next_cycle();
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    while (cycle < first_cycle + gap) next_cycle();
    axil.awaddr = second_address;
    axil.wdata = second_data;
    axil.awvalid = 1'b1;
    axil.wvalid = 1'b1;
    #1;
    while (!axil.awready) begin
      next_cycle();
      #1;
    end
    second_cycle = cycle;
    next_cycle();
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    while (axil.bvalid) next_cycle();
    axil.bready = 1'b0;
  endtask

  // A staging write at every cycle from the commit to the end of the hold
  task automatic test_hold_sweep();
    int commit_cycle;
    int command_cycle;
    int first_cycle;
    int second_cycle;
    logic [3:0] error;
    int done_cycle;
    int table_number;
    int unsigned index;
    logic [LIMIT_ENTRY_W-1:0] entry;
    version_t version;
    int earliest;
    $display("[%0t] staging write in each cycle from Tc to Tc+%0d", $time,
             COMMIT_DELAY + STAGING_HOLD);
    earliest = 1 << 30;
    fast = 1'b1;
    records_on = 1'b1;
    for (int offset = 0; offset <= int'(COMMIT_DELAY + STAGING_HOLD); offset++) begin
      table_number = offset % TABLES;
      index = (table_number == 3) ? 0 : $urandom_range(0, depth_of(table_number) - 1);
      entry = random_table_entry(table_number);
      load_stage(table_number, index, entry);
      forced_index = '{default: index};
      forced_index[3] = 0;

      // Offset 0 starts the write a cycle early, so that it is busy in the commit's cycle
      if (offset == 0) begin
        write_pair(REG_STAGE_CMD, 32'd1, REG_COMMIT, $urandom(), 1, first_cycle, second_cycle);
        command_cycle = first_cycle;
        commit_cycle  = second_cycle;
      end else begin
        write_pair(REG_COMMIT, $urandom(), REG_STAGE_CMD, 32'd1, offset, first_cycle,
                   second_cycle);
        commit_cycle  = first_cycle;
        command_cycle = second_cycle;
      end
      if (command_cycle - commit_cycle != ((offset == 0) ? -1 : offset)) begin
        $display("ERROR staging command at %0d, commit at %0d, offset %0d", command_cycle,
                 commit_cycle, offset);
        errors++;
      end

      // Records stamped just before the boundary read the entry while the write waits
      forced_record = commit_cycle + int'(COMMIT_DELAY) - 1;
      wait_stage(error, done_cycle);
      forced_record = -100;
      if (error != 0) begin
        $display("ERROR staging at offset %0d ended with error %0d", offset, error);
        errors++;
      end
      if (table_write_cycle <= command_cycle || offset < int'(COMMIT_DELAY + STAGING_HOLD)
          && table_write_cycle < commit_cycle + int'(COMMIT_DELAY + STAGING_HOLD)) begin
        $display("ERROR staging at offset %0d wrote its table at Tc+%0d, inside the hold", offset,
                 table_write_cycle - commit_cycle);
        errors++;
      end
      if (table_write_cycle - commit_cycle < earliest) earliest = table_write_cycle - commit_cycle;
      version.from = committed_at(done_cycle) + 1;
      version.data = stored_part(table_number, entry);
      versions[table_number][row_of(table_number, index)].push_back(version);
      if (committed_at(done_cycle) != committed_at(commit_cycle + 1)) begin
        $display("ERROR another commit during the staging at offset %0d", offset);
        errors++;
      end
      checks++;

      // The next commit makes the entry current; read it back
      commit(first_cycle);
      wait_cycles(int'(COMMIT_DELAY + STAGING_HOLD) + 2);
      stage_read_check(table_number, index);
    end
    $display("[%0t] earliest table write at Tc+%0d", $time, earliest);
    records_on = 1'b0;
    fast = 1'b0;
  endtask

  // A commit write is taken in the cycle it is presented, and refused at the commit record limit
  task automatic test_commit_limit();
    int handshake;
    int presented;
    int commits_before;
    logic [1:0] response;
    logic [EPOCH_W-1:0] epoch_before;
    $display("[%0t] commit writes at and below the commit record limit", $time);
    fast = 1'b1;
    for (int trial = 0; trial < 16; trial++) begin
      commit_hold = trial % 2 == 0;
      write_expect(REG_SCRATCH, $urandom(), OKAY);
      wait_cycles($urandom_range(0, 3));
      commits_before = commit_cycles.size();
      epoch_before = committed_at(cycle);
      presented = cycle;
      axi_write(REG_COMMIT, $urandom(), 4'hF, response, handshake);
      if (handshake != presented) begin
        $display("ERROR commit presented at %0d accepted at %0d", presented, handshake);
        errors++;
      end
      if (commit_hold) begin
        if (response !== SLVERR || commit_cycles.size() != commits_before
            || committed_at(cycle) != epoch_before) begin
          $display("ERROR commit at the limit answered %b and counted %0d", response,
                   commit_cycles.size() - commits_before);
          errors++;
        end
      end else if (response !== OKAY || commit_cycles.size() != commits_before + 1) begin
        $display("ERROR commit below the limit answered %b", response);
        errors++;
      end
      commit_hold = 1'b0;
      checks++;
      wait_cycles(int'(COMMIT_DELAY + STAGING_HOLD));
    end
    fast = 1'b0;
  endtask

  // Tick constants that do not agree are refused and not written
  task automatic test_tick_refusal();
    logic [63:0] odd;
    logic [63:0] inverse;
    logic [63:0] bound;
    $display("[%0t] tick constant refusal", $time);
    for (int trial = 0; trial < 24; trial++) begin
      case (trial % 6)
        0: odd = 64'd25;
        1: odd = 64'd1;
        2: odd = 64'hFFFF_FFFF_FFFF_FFFF;
        3: odd = 64'd3;
        default: odd = random64() | 64'd1;
      endcase
      inverse = odd_inverse(odd);
      bound   = 64'hFFFF_FFFF_FFFF_FFFF / odd;
      case (trial % 4)
        0: begin
          stage_write(1, 2, instrument_with_ticks(odd ^ 64'd1, inverse, bound),
                      (odd == 64'd1) ? 4'd0 : 4'd2);
        end
        1: stage_write(1, 2, instrument_with_ticks(odd, inverse + 64'd2, bound), 4'd2);
        2: stage_write(1, 2, instrument_with_ticks(odd, inverse, bound - 64'd1), 4'd2);
        default: begin
          if (bound != 64'hFFFF_FFFF_FFFF_FFFF)
            stage_write(1, 2, instrument_with_ticks(odd, inverse, bound + 64'd1), 4'd2);
        end
      endcase
      stage_write(1, 2, instrument_with_ticks(odd, inverse, bound), 4'd0);
      stage_read_check(1, 2);
    end
    stage_write(1, 2, instrument_with_ticks(64'd0, random64(), random64()), 4'd0);
    stage_read_check(1, 2);
  endtask

  // Bad table and index
  task automatic test_stage_errors();
    $display("[%0t] staging errors", $time);
    stage_write(4, 0, random_entry_bits(), 4'd3);
    stage_write(32'hFFFF_FFFF, 0, random_entry_bits(), 4'd3);
    stage_write(0, NUM_ACCOUNTS, random_entry_bits(), 4'd1);
    stage_write(1, NUM_INSTRUMENTS, random_table_entry(1), 4'd1);
    stage_write(2, NUM_SESSIONS, random_entry_bits(), 4'd1);
    stage_write(3, 1, random_entry_bits(), 4'd1);
    stage_write(1, 32'h8000_0000, random_table_entry(1), 4'd1);
  endtask

  // Instrument commands and readback
  task automatic test_commands();
    logic [31:0] status;
    logic [31:0] word;
    $display("[%0t] instrument commands and readback", $time);
    for (int trial = 0; trial < 12; trial++) begin
      instrument_expect_id = $urandom();
      instrument_expect_index = INSTRUMENT_INDEX_W'($urandom());
      instrument_expect_op = 2'($urandom_range(1, 3));
      instrument_reply_status = 3'($urandom_range(0, 4));
      instrument_reply_index = INSTRUMENT_INDEX_W'($urandom());
      write_expect(REG_INSTR_ID, instrument_expect_id, OKAY);
      write_expect(REG_INSTR_INDEX, 32'(instrument_expect_index), OKAY);
      write_expect(REG_INSTR_CMD, 32'(instrument_expect_op), OKAY);
      write_expect(REG_INSTR_CMD, 32'(instrument_expect_op), SLVERR);
      do read_value(REG_INSTR_STATUS, status); while (status[0]);
      if (status !== {instrument_reply_index, 9'd0, instrument_reply_status, 4'd0}) begin
        $display("ERROR instrument status %h", status);
        errors++;
      end
      checks++;
    end
    write_expect(REG_INSTR_CMD, 32'd0, SLVERR);
    write_expect(REG_INSTR_CMD, 32'd4, SLVERR);

    for (int trial = 0; trial < 12; trial++) begin
      logic [31:0] key;
      logic [31:0] command;
      readback_expect_table = 2'(trial % 4);
      readback_expect_index = $urandom();
      key = $urandom();
      command = (readback_expect_table == 2'd3) ? 32'($urandom_range(1, 2)) : 32'd1;
      readback_expect_key = (readback_expect_table == 2'd3) ? 32'(command == 32'd2) : key;
      readback_reply_hit = 1'($urandom());
      readback_reply_data = random_entry_bits();
      write_expect(REG_READ_TABLE, 32'(readback_expect_table), OKAY);
      write_expect(REG_READ_INDEX, readback_expect_index, OKAY);
      write_expect(REG_READ_KEY, key, OKAY);
      if (readback_expect_table != 2'd3) write_expect(REG_READ_CMD, 32'd2, SLVERR);
      write_expect(REG_READ_CMD, command, OKAY);
      write_expect(REG_READ_INDEX, 32'd0, SLVERR);
      do read_value(REG_READ_STATUS, status); while (status[0]);
      if (status !== {30'd0, readback_reply_hit, 1'b0}) begin
        $display("ERROR readback status %h", status);
        errors++;
      end
      for (int w = 0; w < 16; w++) begin
        read_value(REG_READ_DATA + 16'(4 * w), word);
        if (word !== readback_reply_data[w*32+:32]) begin
          $display("ERROR readback word %0d: %h expected %h", w, word,
                   readback_reply_data[w*32+:32]);
          errors++;
        end
      end
      read_expect(REG_READ_INDEX, readback_expect_index, OKAY);
      checks++;
    end
    write_expect(REG_READ_TABLE, 32'd3, OKAY);
    write_expect(REG_READ_CMD, 32'd3, SLVERR);
    write_expect(REG_READ_CMD, 32'd0, SLVERR);
    write_expect(REG_READ_TABLE, 32'd4, SLVERR);
    read_expect(REG_READ_TABLE, 32'd3, OKAY);
    read_expect(REG_READ_STATUS, {30'd0, readback_reply_hit, 1'b0}, OKAY);
    if (instrument_requests != 12 || readback_requests != 12) begin
      $display("ERROR %0d instrument and %0d readback requests, expected 12 each",
               instrument_requests, readback_requests);
      errors++;
    end
  endtask

  // Count account commands sent to the kill unit
  always @(posedge clk) begin
    if (!rst && kill_account_command) begin
      account_commands++;
      last_account_kill = kill_account_kill;
    end
  end

  task automatic expect_commands(input int count, input logic kill, input string what);
    wait_cycles(2);
    if (account_commands != count || (count != 0 && last_account_kill !== kill)) begin
      $display("ERROR %s: %0d account commands, last kill %b, expected %0d and %b", what,
               account_commands, last_account_kill, count, kill);
      errors++;
    end
    checks++;
  endtask

  task automatic expect_state(input logic global, input logic [NUM_SESSIONS-1:0] sessions);
    if (kill_global_state !== global || kill_session_state !== sessions) begin
      $display("ERROR kill state %b %b, expected %b %b", kill_global_state, kill_session_state,
               global, sessions);
      errors++;
    end
    checks++;
  endtask

  // Kill registers, their refusals and the kill interrupt
  task automatic test_kill_registers();
    logic [31:0] sessions;
    logic [31:0] account;
    int commands;
    $display("[%0t] kill registers", $time);
    sessions = 32'((64'd1 << NUM_SESSIONS) - 1);
    account = 32'(NUM_ACCOUNTS - 1);
    commands = account_commands;

    // Take kills and releases while the kill unit is idle
    $display("[%0t] kill registers with the kill unit idle", $time);
    write_expect(REG_KILL_GLOBAL, 32'hFFFF_FFFF, OKAY);
    read_expect(REG_KILL_GLOBAL, 32'd1, OKAY);
    write_expect(REG_KILL_SESSION, 32'hFFFF_FFFF, OKAY);
    read_expect(REG_KILL_SESSION, sessions, OKAY);
    expect_state(1'b1, NUM_SESSIONS'(sessions));
    write_expect(REG_KILL_ACCOUNT, account, OKAY);
    read_expect(REG_KILL_ACCOUNT, account, OKAY);
    write_expect(REG_KILL_CMD, 32'd3, SLVERR);
    write_expect(REG_KILL_CMD, 32'd1, OKAY);
    expect_commands(commands + 1, 1'b1, "account kill");
    write_expect(REG_KILL_CMD, 32'd2, OKAY);
    expect_commands(commands + 2, 1'b0, "account release");
    if (NUM_ACCOUNTS < 65536) begin
      write_expect(REG_KILL_ACCOUNT, 32'(NUM_ACCOUNTS), OKAY);
      write_expect(REG_KILL_CMD, 32'd1, SLVERR);
      expect_commands(commands + 2, 1'b0, "kill of an account out of range");
      write_expect(REG_KILL_ACCOUNT, account, OKAY);
    end
    write_expect(REG_KILL_GLOBAL, 32'd0, OKAY);
    write_expect(REG_KILL_SESSION, 32'd0, OKAY);
    read_expect(REG_KILL_GLOBAL, 32'd0, OKAY);
    read_expect(REG_KILL_SESSION, 32'd0, OKAY);
    expect_state(1'b0, '0);

    // While busy, take new kills and refuse releases
    $display("[%0t] kill registers with a sweep running", $time);
    kill_busy = 1'b1;
    write_expect(REG_KILL_SESSION, 32'd1, OKAY);
    read_expect(REG_KILL_SESSION, 32'd1, OKAY);
    write_expect(REG_KILL_SESSION, sessions, OKAY);
    write_expect(REG_KILL_SESSION, 32'd0, SLVERR);
    read_expect(REG_KILL_SESSION, sessions, OKAY);
    write_expect(REG_KILL_GLOBAL, 32'd0, OKAY);
    write_expect(REG_KILL_GLOBAL, 32'd1, OKAY);
    write_expect(REG_KILL_GLOBAL, 32'd0, SLVERR);
    read_expect(REG_KILL_GLOBAL, 32'd1, OKAY);
    expect_state(1'b1, NUM_SESSIONS'(sessions));
    write_expect(REG_KILL_CMD, 32'd2, SLVERR);
    expect_commands(commands + 2, 1'b0, "release while busy");
    write_expect(REG_KILL_CMD, 32'd1, OKAY);
    expect_commands(commands + 3, 1'b1, "account kill while busy");

    // Refuse a second account kill while one waits for its sweep
    kill_account_waiting = 1'b1;
    write_expect(REG_KILL_CMD, 32'd1, SLVERR);
    expect_commands(commands + 3, 1'b1, "account kill while another waits");
    kill_account_waiting = 1'b0;

    // Report status, then release once the unit is idle
    kill_done = 1'b1;
    kill_waiting = NUM_SESSIONS'(sessions);
    read_expect(REG_KILL_STATUS, {16'd0, 8'(sessions), 8'd3}, OKAY);
    kill_busy = 1'b0;
    kill_waiting = '0;
    read_expect(REG_KILL_STATUS, 32'd2, OKAY);
    kill_done = 1'b0;
    write_expect(REG_KILL_GLOBAL, 32'd0, OKAY);
    write_expect(REG_KILL_SESSION, 32'd0, OKAY);
    write_expect(REG_KILL_CMD, 32'd2, OKAY);
    expect_commands(commands + 4, 1'b0, "release after the sweep");
    expect_state(1'b0, '0);

    // Set the session bit on a disconnect
    kill_disconnect = 1;
    next_cycle();
    kill_disconnect = '0;
    read_expect(REG_KILL_SESSION, 32'd1, OKAY);
    write_expect(REG_KILL_SESSION, 32'd0, OKAY);

    // Raise the kill interrupt on a done event
    $display("[%0t] kill done interrupt", $time);
    kill_done_event = 1'b1;
    next_cycle();
    kill_done_event = 1'b0;
    read_expect(REG_IRQ_STATUS, 32'd2, OKAY);
    if (irq !== 1'b0) begin
      $display("ERROR irq high with the kill interrupt masked");
      errors++;
    end
    write_expect(REG_IRQ_MASK, 32'd2, OKAY);
    wait_cycles(1);
    if (irq !== 1'b1) begin
      $display("ERROR irq low with a pending kill interrupt");
      errors++;
    end
    write_expect(REG_IRQ_STATUS, 32'd2, OKAY);
    read_expect(REG_IRQ_STATUS, 32'd0, OKAY);
    write_expect(REG_IRQ_MASK, 32'd0, OKAY);
    checks++;
  endtask

  // Interrupt and anomaly counter
  task automatic test_interrupt();
    logic [31:0] count;
    $display("[%0t] anomaly interrupt", $time);
    read_expect(REG_IRQ_STATUS, 32'd0, OKAY);
    anomalies_on = 1'b1;
    wait_cycles(400);
    anomalies_on = 1'b0;
    wait_cycles(2);
    read_value(REG_ANOMALY_COUNT, count);
    if (count != anomaly_expected || anomaly_expected == 0) begin
      $display("ERROR anomaly count %0d, expected %0d", count, anomaly_expected);
      errors++;
    end
    read_expect(REG_IRQ_STATUS, 32'd1, OKAY);
    if (irq !== 1'b0) begin
      $display("ERROR irq high while masked");
      errors++;
    end
    write_expect(REG_IRQ_MASK, 32'd1, OKAY);
    wait_cycles(1);
    if (irq !== 1'b1) begin
      $display("ERROR irq low with a pending anomaly");
      errors++;
    end
    write_expect(REG_IRQ_STATUS, 32'd0, OKAY);
    read_expect(REG_IRQ_STATUS, 32'd1, OKAY);
    write_expect(REG_IRQ_STATUS, 32'd1, OKAY);
    read_expect(REG_IRQ_STATUS, 32'd0, OKAY);
    if (irq !== 1'b0) begin
      $display("ERROR irq still high after clear");
      errors++;
    end
    checks++;
  endtask

  // Random staging, commits and staged reads
  task automatic test_random(input int operations);
    int handshake;
    int unsigned table_number;
    int unsigned index;
    logic [LIMIT_ENTRY_W-1:0] entry;
    $display("[%0t] random staging and commits, %0d operations", $time, operations);
    for (int n = 0; n < operations; n++) begin
      fast = 1'($urandom_range(0, 1));
      table_number = $urandom_range(0, TABLES - 1);
      index = $urandom_range(0, depth_of(table_number) - 1);
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          entry = random_table_entry(table_number);
          stage_write(table_number, index, entry, 4'd0);
        end
        4, 5: commit(handshake);
        6: repeat ($urandom_range(2, 6)) commit(handshake);
        7: stage_read_check(table_number, index);
        default: wait_cycles($urandom_range(1, 40));
      endcase
      if (n % 100 == 0) begin
        $display("[%0t] operation %0d: epoch %0h, %0d table reads, %0d errors", $time, n, epoch,
                 table_reads, errors);
      end
    end
    fast = 1'b0;
  endtask

  // Many commits with entries left untouched
  task automatic test_untouched(input int commits);
    int handshake;
    $display("[%0t] %0d commits without staging", $time, commits);
    fast = 1'b1;
    for (int n = 0; n < commits; n++) commit(handshake);
    wait_cycles(20);
    for (int t = 0; t < TABLES; t++) stage_read_check(t, 0);
    fast = 1'b0;
  endtask

  // Reset in the middle of accesses, then an access in the first cycle after reset
  task automatic test_reset_mid_access();
    logic [31:0] value;
    int handshake;
    int released;
    int accepted;
    logic read_taken;
    $display("[%0t] reset in mid-access", $time);
    fast = 1'b1;
    load_stage(1, 1, random_table_entry(1));
    commit(handshake);
    write_expect(REG_STAGE_CMD, 32'd1, OKAY);
    wait_cycles(5);

    // Present a write and a read, then reset before either completes
    value = $urandom();
    axil.awaddr = REG_SCRATCH;
    axil.wdata = value;
    axil.wstrb = 4'hF;
    axil.awvalid = 1'b1;
    axil.wvalid = 1'b1;
    axil.araddr = REG_SCRATCH;
    axil.arvalid = 1'b1;
    rst = 1'b1;
    #1;
    if (axil.awready || axil.arready) begin
      $display("ERROR ready in reset");
      errors++;
    end
    clear_model();
    wait_cycles(2);
    rst = 1'b0;
    units_busy = 1'b1;
    released = cycle;

    // The write waits through the sweep and a busy neighbour
    accepted = -1;
    read_taken = 1'b0;
    while (accepted < 0) begin
      if (read_taken) axil.arvalid = 1'b0;
      if (cycle - released == int'(NUM_INSTRUMENTS) + 20) units_busy = 1'b0;
      #1;
      if (axil.awready) accepted = cycle;
      if (axil.arvalid && axil.arready) read_taken = 1'b1;
      next_cycle();
    end
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.arvalid = 1'b0;
    if (accepted < released + int'(NUM_INSTRUMENTS) + 20) begin
      $display("ERROR write accepted at %0d, before busy ended", accepted);
      errors++;
    end
    axil.bready = 1'b1;
    axil.rready = 1'b1;
    wait_cycles(3);
    axil.bready = 1'b0;
    axil.rready = 1'b0;
    $display("[%0t] first access after reset accepted %0d cycles after release", $time,
             accepted - released);
    read_expect(REG_SCRATCH, value, OKAY);
    read_expect(REG_STAGE_STATUS, 32'd0, OKAY);
    read_expect(REG_EPOCH_LOW, 32'd0, OKAY);
    read_expect(REG_KILL_GLOBAL, 32'd0, OKAY);
    read_expect(REG_IRQ_STATUS, 32'd0, OKAY);
    read_expect(REG_ANOMALY_COUNT, 32'd0, OKAY);
    read_expect(REG_STATUS, 32'd0, OKAY);
    for (int t = 0; t < TABLES; t++) stage_read_check(t, 0);
    stage_read_check(1, 1);
    fast = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned operations;
    if (!$value$plusargs("test=%s", test_name)) test_name = NAME;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operations)) operations = 600;
    void'($urandom(seed));
    $display("[%0t] %s: seed %0d, sizes %0d/%0d/%0d/%0d", $time, test_name, seed, NUM_SESSIONS,
             NUM_ACCOUNTS, NUM_INSTRUMENTS, NUM_HANDLES);
    errors = 0;
    checks = 0;
    table_reads = 0;
    read_rate = 50;
    forced_record = -100;
    fast = 1'b0;
    anomalies_on = 1'b0;
    instrument_requests = 0;
    readback_requests = 0;
    for (int s = 0; s < int'(NUM_SESSIONS); s++) begin
      order_sequence[s] = $urandom();
      execution_sequence[s] = $urandom();
    end
    idle_master();
    reset_block(0);

    test_registers();
    test_epoch_preset();
    test_stage_errors();
    test_tick_refusal();
    test_commit_offsets();
    test_hold();
    test_hold_sweep();
    test_commit_limit();
    test_commands();
    test_interrupt();
    test_random(int'(operations));
    test_untouched(300);
    test_random(int'(operations) / 4);
    test_reset_mid_access();
    records_on = 1'b1;
    test_random(int'(operations) / 4);

    wait_cycles(20);
    $display("[%0t] %0d register checks, %0d table reads checked, final epoch %0h", $time, checks,
             table_reads, epoch);
    if (table_reads < 1000) begin
      $display("ERROR only %0d table reads checked", table_reads);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("ERROR %0d mismatches", errors);
    $finish;
  end

  // Watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("ERROR watchdog expired after %0d cycles", limit);
    $finish;
  end
endmodule
