// Configuration register file

module szp_config_regs
  import szp_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned NUM_ACCOUNTS = 4096,
    parameter int unsigned NUM_INSTRUMENTS = 32768,
    parameter int unsigned NUM_HANDLES = 65536
) (
    input logic clk,
    input logic rst,

    szp_axil_if.slave axil,
    szp_cmd_if.requester instrument_command,
    szp_readback_if.requester readback,

    input logic record_done,
    input logic commit_hold,
    input logic busy,

    output logic write_epoch_low,
    output logic write_epoch_high,
    output logic write_commit,
    output logic write_stage_table,
    output logic write_stage_index,
    output logic write_stage_data,
    output logic write_stage_command,
    output logic [3:0] write_data_word,
    output logic [AXIL_DATA_W-1:0] write_data,
    input logic [EPOCH_W-1:0] committed,
    input logic [31:0] stage_table,
    input logic [31:0] stage_index,
    input logic [LIMIT_ENTRY_W-1:0] stage_entry,
    input logic stage_busy,
    input logic [3:0] stage_error,

    input logic [ANOMALY_W-1:0] anomaly,
    input logic [31:0] reference_dropped,
    input logic [NUM_SESSIONS-1:0][SEQ_W-1:0] order_sequence,
    input logic [NUM_SESSIONS-1:0][SEQ_W-1:0] execution_sequence,

    output logic kill_global_state,
    output logic [NUM_SESSIONS-1:0] kill_session_state,
    output logic kill_account_command,
    output logic kill_account_kill,
    output logic [$clog2(NUM_ACCOUNTS)-1:0] kill_account_index,
    output logic [NUM_SESSIONS-1:0] cancel_on_disconnect,
    output logic [NUM_SESSIONS-1:0][15:0] cancel_gap,
    input logic [NUM_SESSIONS-1:0] kill_disconnect,
    input logic kill_busy,
    input logic kill_done,
    input logic kill_done_event,
    input logic [NUM_SESSIONS-1:0] kill_waiting,
    input logic kill_account_waiting,
    input logic [3:0] kill_accounts_waiting,

    output logic irq
);
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned SESSION_LOW = $clog2(REG_SESSION_STRIDE);
  localparam logic [15:0] MIN_CANCEL_INTERVAL = 16'd6;
  localparam logic [1:0] SESSION_CONTROL = 2'd0;
  localparam logic [1:0] SESSION_CANCEL_INTERVAL = 2'd1;
  localparam logic [1:0] SESSION_ORDER_SEQUENCE = 2'd2;
  localparam logic [1:0] SESSION_EXECUTION_SEQUENCE = 2'd3;
  localparam logic [31:0] BUILD_VALUE = {
    8'($clog2(NUM_HANDLES)), 8'($clog2(NUM_INSTRUMENTS)), 8'($clog2(NUM_ACCOUNTS)), 8'(NUM_SESSIONS)
  };

  typedef logic [AXIL_ADDR_W-1:2] word_t;
  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_REQUEST,
    ENGINE_WAIT
  } engine_e;

  // Byte offsets within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t word_of(input logic [AXIL_ADDR_W-1:0] address);
    return address[AXIL_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI4-Lite handshakes
  logic write_fire;
  logic read_fire;
  word_t write_word;
  word_t read_word;
  logic full_word;
  logic write_ok;
  logic read_ok;
  logic [WORD_W-1:0] read_value;

  // Register write enables
  logic write_irq_status, write_irq_mask, write_scratch;
  logic write_instrument_id, write_instrument_index, write_instrument_command;
  logic write_kill_global, write_kill_session, write_kill_account, write_kill_command;
  logic write_session_control, write_session_interval;
  logic write_read_table, write_read_index, write_read_key, write_read_command;
  logic [WINDOW_W-SESSION_LOW-1:0] write_session;

  // Register state
  logic irq_pending;
  logic irq_mask;
  logic [WORD_W-1:0] scratch;
  logic record_seen;
  logic [31:0] anomaly_count;
  logic anomaly_seen;
  logic [INSTRUMENT_ID_W-1:0] instrument_id;
  logic [INSTRUMENT_INDEX_W-1:0] instrument_index;
  logic [1:0] instrument_op;
  engine_e instrument_state;
  logic [2:0] instrument_status;
  logic [INSTRUMENT_INDEX_W-1:0] instrument_result;
  logic kill_global;
  logic [NUM_SESSIONS-1:0] kill_session;
  logic [ACCOUNT_FIELD_W-1:0] kill_account;
  logic irq_kill_pending;
  logic irq_kill_mask;
  logic session_cancel_on_disconnect[NUM_SESSIONS];
  logic [15:0] session_cancel_interval[NUM_SESSIONS];
  logic [1:0] read_table;
  logic [31:0] read_index;
  logic [INSTRUMENT_ID_W-1:0] read_key;
  logic read_clear;
  engine_e readback_state;
  logic read_hit;
  logic [LIMIT_ENTRY_W-1:0] read_data;

  // Accept a write when address and data are both present and the response slot is free
  assign axil.awready = !rst && !busy && axil.awvalid && axil.wvalid
      && (!axil.bvalid || axil.bready);
  assign axil.wready = axil.awready;
  assign axil.arready = !rst && !busy && axil.arvalid && (!axil.rvalid || axil.rready);
  assign write_fire = axil.awready;
  assign write_data = axil.wdata;
  assign read_fire = axil.arready;
  assign write_word = word_of(axil.awaddr);
  assign read_word = word_of(axil.araddr);
  assign full_word = axil.wstrb == '1;

  // Decode writes; anything refused gets SLVERR and changes nothing
  always_comb begin
    write_irq_status = 1'b0;
    write_irq_mask = 1'b0;
    write_scratch = 1'b0;
    write_epoch_low = 1'b0;
    write_epoch_high = 1'b0;
    write_commit = 1'b0;
    write_stage_table = 1'b0;
    write_stage_index = 1'b0;
    write_stage_data = 1'b0;
    write_stage_command = 1'b0;
    write_instrument_id = 1'b0;
    write_instrument_index = 1'b0;
    write_instrument_command = 1'b0;
    write_kill_global = 1'b0;
    write_kill_session = 1'b0;
    write_kill_account = 1'b0;
    write_kill_command = 1'b0;
    write_session_control = 1'b0;
    write_session_interval = 1'b0;
    write_read_table = 1'b0;
    write_read_index = 1'b0;
    write_read_key = 1'b0;
    write_read_command = 1'b0;
    write_session = axil.awaddr[WINDOW_W-1:SESSION_LOW];
    write_data_word = axil.awaddr[WINDOW_W-1:2];

    if (write_fire && full_word) begin
      case (write_word)
        word_of(REG_IRQ_STATUS): write_irq_status = 1'b1;
        word_of(REG_IRQ_MASK): write_irq_mask = 1'b1;
        word_of(REG_SCRATCH): write_scratch = 1'b1;
        word_of(REG_EPOCH_LOW): write_epoch_low = !record_seen && !record_done;
        word_of(REG_EPOCH_HIGH): write_epoch_high = !record_seen && !record_done;
        word_of(REG_COMMIT): write_commit = !commit_hold;
        word_of(REG_STAGE_TABLE): write_stage_table = !stage_busy;
        word_of(REG_STAGE_INDEX): write_stage_index = !stage_busy;
        word_of(
            REG_STAGE_CMD
        ): begin
          write_stage_command = !stage_busy && (axil.wdata == 32'd1 || axil.wdata == 32'd2);
        end
        word_of(REG_INSTR_ID): write_instrument_id = instrument_state == ENGINE_IDLE;
        word_of(REG_INSTR_INDEX): write_instrument_index = instrument_state == ENGINE_IDLE;
        word_of(
            REG_INSTR_CMD
        ): begin
          write_instrument_command = instrument_state == ENGINE_IDLE && axil.wdata >= 32'd1
              && axil.wdata <= 32'd3;
        end
        word_of(REG_KILL_GLOBAL): write_kill_global = !kill_busy || axil.wdata[0] || !kill_global;
        word_of(
            REG_KILL_SESSION
        ): begin
          write_kill_session = !kill_busy || (kill_session & ~axil.wdata[NUM_SESSIONS-1:0]) == '0;
        end
        word_of(REG_KILL_ACCOUNT): write_kill_account = 1'b1;
        word_of(
            REG_KILL_CMD
        ): begin
          write_kill_command = (axil.wdata == 32'd1 && !kill_account_waiting
              || axil.wdata == 32'd2 && !kill_busy) && 32'(kill_account) < NUM_ACCOUNTS;
        end
        word_of(
            REG_READ_TABLE
        ): begin
          write_read_table = readback_state == ENGINE_IDLE && axil.wdata < 32'd4;
        end
        word_of(REG_READ_INDEX): write_read_index = readback_state == ENGINE_IDLE;
        word_of(REG_READ_KEY): write_read_key = readback_state == ENGINE_IDLE;
        word_of(
            REG_READ_CMD
        ): begin
          write_read_command = readback_state == ENGINE_IDLE && (axil.wdata == 32'd1
              || axil.wdata == 32'd2 && read_table == readback.TABLE_COUNTERS);
        end
        default: begin
          if (axil.awaddr[AXIL_ADDR_W-1:WINDOW_W] == REG_STAGE_DATA[AXIL_ADDR_W-1:WINDOW_W]) begin
            write_stage_data = !stage_busy;
          end
          if (axil.awaddr[AXIL_ADDR_W-1:WINDOW_W] == REG_SESSION_BASE[AXIL_ADDR_W-1:WINDOW_W]
              && 32'(write_session) < 32'(NUM_SESSIONS)) begin
            write_session_control  = axil.awaddr[3:2] == SESSION_CONTROL;
            write_session_interval = axil.awaddr[3:2] == SESSION_CANCEL_INTERVAL;
          end
        end
      endcase
    end

    write_ok = write_irq_status || write_irq_mask || write_scratch || write_epoch_low
        || write_epoch_high || write_commit || write_stage_table || write_stage_index
        || write_stage_data || write_stage_command || write_instrument_id
        || write_instrument_index || write_instrument_command || write_kill_global
        || write_kill_session || write_kill_account || write_kill_command
        || write_session_control || write_session_interval || write_read_table
        || write_read_index || write_read_key || write_read_command;
  end

  // Write response
  always_ff @(posedge clk) begin
    if (rst) begin
      axil.bvalid <= 1'b0;
      axil.bresp  <= RESP_OKAY;
    end else if (write_fire) begin
      axil.bvalid <= 1'b1;
      axil.bresp  <= write_ok ? RESP_OKAY : RESP_SLVERR;
    end else if (axil.bready) begin
      axil.bvalid <= 1'b0;
    end
  end

  // Register the anomaly flags first
  // They are decided late in the ledger stage of the execution lane, so the counter and the
  // interrupt take them one cycle later.
  always_ff @(posedge clk) begin
    if (rst) begin
      anomaly_seen <= 1'b0;
    end else begin
      anomaly_seen <= anomaly != '0;
    end
  end

  // Plain registers
  always_ff @(posedge clk) begin
    if (rst) begin
      irq_pending <= 1'b0;
      irq_mask <= 1'b0;
      scratch <= '0;
      record_seen <= 1'b0;
      anomaly_count <= '0;
      kill_global <= 1'b0;
      kill_session <= '0;
      kill_account <= '0;
      kill_account_command <= 1'b0;
      kill_account_kill <= 1'b0;
      irq_kill_pending <= 1'b0;
      irq_kill_mask <= 1'b0;
    end else begin
      if (write_irq_status && axil.wdata[0]) irq_pending <= 1'b0;
      if (anomaly_seen) irq_pending <= 1'b1;
      if (write_irq_mask) irq_mask <= axil.wdata[0];
      if (write_scratch) scratch <= axil.wdata;
      if (record_done) record_seen <= 1'b1;
      if (anomaly_seen) anomaly_count <= anomaly_count + 32'd1;
      if (write_kill_global) kill_global <= axil.wdata[0];
      kill_session <= (write_kill_session ? axil.wdata[NUM_SESSIONS-1:0] : kill_session)
          | kill_disconnect;
      if (write_kill_account) kill_account <= axil.wdata[ACCOUNT_FIELD_W-1:0];
      kill_account_command <= write_kill_command;
      kill_account_kill <= axil.wdata == 32'd1;
      if (write_irq_status && axil.wdata[1]) irq_kill_pending <= 1'b0;
      if (kill_done_event) irq_kill_pending <= 1'b1;
      if (write_irq_mask) irq_kill_mask <= axil.wdata[1];
    end
  end

  assign irq = irq_pending && irq_mask || irq_kill_pending && irq_kill_mask;

  // Kill state for the kill unit
  assign kill_global_state = kill_global;
  assign kill_session_state = kill_session;

  always_ff @(posedge clk) begin
    kill_account_index <= kill_account[$clog2(NUM_ACCOUNTS)-1:0];
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_kill
    assign cancel_on_disconnect[s] = session_cancel_on_disconnect[s];
    assign cancel_gap[s] = session_cancel_interval[s];
  end

  // Session registers
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        session_cancel_on_disconnect[s] <= 1'b0;
        session_cancel_interval[s] <= MIN_CANCEL_INTERVAL;
      end
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (write_session_control && 32'(write_session) == s) begin
          session_cancel_on_disconnect[s] <= axil.wdata[0];
        end
        if (write_session_interval && 32'(write_session) == s) begin
          session_cancel_interval[s] <= (axil.wdata[15:0] < MIN_CANCEL_INTERVAL)
              ? MIN_CANCEL_INTERVAL : axil.wdata[15:0];
        end
      end
    end
  end


  // Instrument commands to the lookup engine
  always_ff @(posedge clk) begin
    if (rst) begin
      instrument_id <= '0;
      instrument_index <= '0;
      instrument_op <= '0;
      instrument_state <= ENGINE_IDLE;
      instrument_status <= '0;
      instrument_result <= '0;
    end else begin
      if (write_instrument_id) instrument_id <= axil.wdata;
      if (write_instrument_index) instrument_index <= axil.wdata[INSTRUMENT_INDEX_W-1:0];
      case (instrument_state)
        ENGINE_IDLE: begin
          if (write_instrument_command) begin
            instrument_op <= axil.wdata[1:0];
            instrument_state <= ENGINE_REQUEST;
          end
        end
        ENGINE_REQUEST: begin
          if (instrument_command.req_ready) instrument_state <= ENGINE_WAIT;
        end
        default: ;
      endcase
      if (instrument_state != ENGINE_IDLE && instrument_command.resp_valid
          && (instrument_state == ENGINE_WAIT || instrument_command.req_ready)) begin
        instrument_status <= instrument_command.resp_status;
        instrument_result <= instrument_command.resp_index;
        instrument_state  <= ENGINE_IDLE;
      end
    end
  end

  assign instrument_command.req_valid = instrument_state == ENGINE_REQUEST;
  assign instrument_command.req_op = instrument_op;
  assign instrument_command.req_id = instrument_id;
  assign instrument_command.req_index = instrument_index;

  // Table readback through a pseudo-record
  always_ff @(posedge clk) begin
    if (rst) begin
      read_table <= '0;
      read_index <= '0;
      read_key <= '0;
      read_clear <= 1'b0;
      readback_state <= ENGINE_IDLE;
      read_hit <= 1'b0;
      read_data <= '0;
    end else begin
      if (write_read_table) read_table <= axil.wdata[1:0];
      if (write_read_index) read_index <= axil.wdata;
      if (write_read_key) read_key <= axil.wdata;
      case (readback_state)
        ENGINE_IDLE: begin
          if (write_read_command) begin
            read_clear <= axil.wdata == 32'd2;
            readback_state <= ENGINE_REQUEST;
          end
        end
        ENGINE_REQUEST: if (readback.req_ready) readback_state <= ENGINE_WAIT;
        default: ;
      endcase
      if (readback_state != ENGINE_IDLE && readback.resp_valid
          && (readback_state == ENGINE_WAIT || readback.req_ready)) begin
        read_hit <= readback.resp_hit;
        read_data <= readback.resp_data;
        readback_state <= ENGINE_IDLE;
      end
    end
  end

  assign readback.req_valid = readback_state == ENGINE_REQUEST;
  assign readback.req_table = read_table;
  assign readback.req_index = read_index;
  // The counters need no key, so it carries the clear request instead
  assign readback.req_key = (read_table == readback.TABLE_COUNTERS)
      ? INSTRUMENT_ID_W'(read_clear) : read_key;

  // Read mux
  always_comb begin
    read_value = '0;
    read_ok = 1'b1;
    case (read_word)
      word_of(REG_ID): read_value = ID_VALUE;
      word_of(REG_VERSION): read_value = VERSION_VALUE;
      word_of(REG_BUILD): read_value = BUILD_VALUE;
      word_of(REG_STATUS): read_value = {30'd0, record_seen, busy};
      word_of(REG_IRQ_STATUS): read_value = {30'd0, irq_kill_pending, irq_pending};
      word_of(REG_IRQ_MASK): read_value = {30'd0, irq_kill_mask, irq_mask};
      word_of(REG_SCRATCH): read_value = scratch;
      word_of(REG_EPOCH_LOW): read_value = committed[WORD_W-1:0];
      word_of(REG_EPOCH_HIGH): read_value = committed[EPOCH_W-1:WORD_W];
      word_of(REG_COMMIT): read_value = '0;
      word_of(REG_STAGE_TABLE): read_value = stage_table;
      word_of(REG_STAGE_INDEX): read_value = stage_index;
      word_of(REG_STAGE_CMD): read_value = '0;
      word_of(REG_STAGE_STATUS): read_value = {24'd0, stage_error, 3'd0, stage_busy};
      word_of(REG_INSTR_ID): read_value = instrument_id;
      word_of(REG_INSTR_INDEX): read_value = 32'(instrument_index);
      word_of(REG_INSTR_CMD): read_value = '0;
      word_of(
          REG_INSTR_STATUS
      ): begin
        read_value = {
          instrument_result, 9'd0, instrument_status, 3'd0, instrument_state != ENGINE_IDLE
        };
      end
      word_of(REG_KILL_GLOBAL): read_value = {31'd0, kill_global};
      word_of(REG_KILL_SESSION): read_value = 32'(kill_session);
      word_of(REG_KILL_ACCOUNT): read_value = 32'(kill_account);
      word_of(REG_KILL_CMD): read_value = '0;
      word_of(
          REG_KILL_STATUS
      ): begin
        read_value = {12'd0, kill_accounts_waiting, 8'(kill_waiting), 6'd0, kill_done, kill_busy};
      end
      word_of(REG_READ_TABLE): read_value = 32'(read_table);
      word_of(REG_READ_INDEX): read_value = read_index;
      word_of(REG_READ_KEY): read_value = read_key;
      word_of(REG_READ_CMD): read_value = '0;
      word_of(REG_READ_STATUS): read_value = {30'd0, read_hit, readback_state != ENGINE_IDLE};
      word_of(REG_ANOMALY_COUNT): read_value = anomaly_count;
      word_of(REG_REF_DROP_COUNT): read_value = reference_dropped;
      default: begin
        read_ok = 1'b0;
        if (axil.araddr[AXIL_ADDR_W-1:WINDOW_W] == REG_STAGE_DATA[AXIL_ADDR_W-1:WINDOW_W]) begin
          read_value = stage_entry[axil.araddr[WINDOW_W-1:2]*WORD_W+:WORD_W];
          read_ok = 1'b1;
        end
        if (axil.araddr[AXIL_ADDR_W-1:WINDOW_W] == REG_READ_DATA[AXIL_ADDR_W-1:WINDOW_W]) begin
          read_value = read_data[axil.araddr[WINDOW_W-1:2]*WORD_W+:WORD_W];
          read_ok = 1'b1;
        end
        if (axil.araddr[AXIL_ADDR_W-1:WINDOW_W] == REG_SESSION_BASE[AXIL_ADDR_W-1:WINDOW_W]) begin
          for (int s = 0; s < NUM_SESSIONS; s++) begin
            if (32'(axil.araddr[WINDOW_W-1:SESSION_LOW]) == s) begin
              read_ok = 1'b1;
              case (axil.araddr[3:2])
                SESSION_CONTROL: read_value = {31'd0, session_cancel_on_disconnect[s]};
                SESSION_CANCEL_INTERVAL: read_value = 32'(session_cancel_interval[s]);
                SESSION_ORDER_SEQUENCE: read_value = order_sequence[s];
                SESSION_EXECUTION_SEQUENCE: read_value = execution_sequence[s];
                default: read_value = '0;
              endcase
            end
          end
        end
      end
    endcase
  end

  // Read response
  always_ff @(posedge clk) begin
    if (rst) begin
      axil.rvalid <= 1'b0;
      axil.rdata  <= '0;
      axil.rresp  <= RESP_OKAY;
    end else if (read_fire) begin
      axil.rvalid <= 1'b1;
      axil.rdata  <= read_value;
      axil.rresp  <= read_ok ? RESP_OKAY : RESP_SLVERR;
    end else if (axil.rready) begin
      axil.rvalid <= 1'b0;
    end
  end
endmodule
