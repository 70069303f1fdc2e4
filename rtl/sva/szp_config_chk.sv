// Configuration unit assertions

module szp_config_chk
  import szp_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic busy,
    input logic init_busy,

    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic [AXIL_DATA_W-1:0] rdata,
    input logic [1:0] rresp,

    input logic [EPOCH_W-1:0] committed,
    input logic [EPOCH_W-1:0] current,
    input logic epoch_load,
    input logic commit,
    input logic staging_hold,

    input logic [3:0] read_enable,
    input logic [3:0] table_read,
    input logic instrument_ahead_en,
    input logic [15:0] instrument_ahead_index,
    input logic [15:0] instrument_index,
    input logic [3:0] access_grant,
    input logic access_write,
    input logic [EPOCH_W-1:0] access_tag,
    input logic [EPOCH_W-1:0] read_tag_0[4],
    input logic [EPOCH_W-1:0] read_tag_1[4],
    input logic [EPOCH_W-1:0] read_epoch[4],
    input logic static_global_read,
    input logic rate_global_read,
    input logic [EPOCH_W-1:0] static_global_epoch,
    input logic [EPOCH_W-1:0] rate_global_epoch,

    input logic command_valid,
    input logic command_ready,
    input logic [1:0] command_op,
    input logic [INSTRUMENT_ID_W-1:0] command_id,
    input logic readback_valid,
    input logic readback_ready,
    input logic [1:0] readback_table
);
  logic [3:0] read_pending;
  logic [3:0] gate_pending;

  // Reads of a gate cancel's slot. szp_epoch_proof_chk writes them at the top level, and they
  // stay clear where the unit is tested alone.
  logic [3:0] gate_read = '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= '0;
      gate_pending <= '0;
    end else begin
      read_pending <= read_enable;
      gate_pending <= gate_read;
    end
  end

  // No transfer is taken in reset or while the block initializes
  assert property (@(posedge clk) (rst || busy) |-> !awready && !wready && !arready);
  assert property (@(posedge clk) awready == wready);
  assert property (@(posedge clk) disable iff (rst) awready |-> awvalid && wvalid);
  assert property (@(posedge clk) disable iff (rst) arready |-> arvalid);

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(bresp));
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));
  assert property (@(posedge clk) disable iff (rst) bresp != 2'b01 && rresp != 2'b01);

  // The epoch of new records trails the committed one by at most the commit delay
  assert property (@(posedge clk) disable iff (rst)
      committed >= current && committed - current <= EPOCH_W'(COMMIT_DELAY));
  assert property (@(posedge clk) disable iff (rst) $past(
      rst
  ) || $past(
      epoch_load
  ) || current == $past(
      current
  ) || current == $past(
      current
  ) + 1);
  assert property (@(posedge clk) disable iff (rst) $past(
      rst
  ) || $past(
      epoch_load
  ) || committed == $past(
      committed
  ) + EPOCH_W'($past(
      commit
  )));

  // The instrument reader presents each read a cycle ahead as well
  assert property (@(posedge clk) disable iff (rst) $past(rst) || read_enable[1] == $past(
      instrument_ahead_en
  ));
  assert property (@(posedge clk) disable iff (rst)
      read_enable[1] && !$past(rst) |-> instrument_index == $past(instrument_ahead_index));

  // Staging never takes a pipeline read cycle, and writes only outside the hold
  for (genvar t = 0; t < 4; t++) begin : g_table
    assert property (@(posedge clk) disable iff (rst) !(access_grant[t] && table_read[t]));
    assert property (@(posedge clk) disable iff (rst)
        access_grant[t] && access_write |-> !staging_hold && !commit);

    // Every read but a gate cancel's finds a version no later than its epoch
    assert property (@(posedge clk) disable iff (rst || init_busy)
        read_pending[t] && !gate_pending[t]
        |-> read_tag_0[t] <= read_epoch[t] || read_tag_1[t] <= read_epoch[t]);
  end
  assert property (@(posedge clk) disable iff (rst)
      (|access_grant) && access_write |-> access_tag == committed + 1);

  // One global read serves the static checks and the rate buckets with one epoch. A static
  // read must therefore come with a rate read of the same epoch.
  assert property (@(posedge clk) disable iff (rst) static_global_read |-> rate_global_read);
  assert property (@(posedge clk) disable iff (rst) static_global_read && rate_global_read
      |-> static_global_epoch == rate_global_epoch);

  // Requests hold until taken
  assert property (@(posedge clk) disable iff (rst)
      command_valid && !command_ready |=> command_valid && $stable(
      command_op
  ) && $stable(
      command_id
  ));
  assert property (@(posedge clk) disable iff (rst)
      readback_valid && !readback_ready |=> readback_valid && $stable(
      readback_table
  ));

  // The sweep runs once per reset
  assert property (@(posedge clk) disable iff (rst) !init_busy |=> !init_busy);
endmodule

bind szp_config szp_config_chk u_config_chk (
    .clk(clk),
    .rst(rst),
    .busy(busy),
    .init_busy(init_busy),
    .awvalid(axil.awvalid),
    .awready(axil.awready),
    .wvalid(axil.wvalid),
    .wready(axil.wready),
    .bvalid(axil.bvalid),
    .bready(axil.bready),
    .bresp(axil.bresp),
    .arvalid(axil.arvalid),
    .arready(axil.arready),
    .rvalid(axil.rvalid),
    .rready(axil.rready),
    .rdata(axil.rdata),
    .rresp(axil.rresp),
    .committed(committed),
    .current(epoch),
    .epoch_load(write_epoch_low || write_epoch_high),
    .commit(write_commit),
    .staging_hold(staging_hold),
    .read_enable({
      global_limits.rd_en, session_limits.rd_en, instrument_limits.rd_en, account_limits.rd_en
    }),
    .table_read({
      u_global.read_enable, u_session.read_enable, u_instrument.read_enable, u_account.read_enable
    }),
    .instrument_ahead_en(instrument_limits.ahead_en),
    .instrument_ahead_index(instrument_limits.ahead_index),
    .instrument_index(instrument_limits.rd_index),
    .access_grant(access_grant),
    .access_write(access_write),
    .access_tag(access_tag),
    .read_tag_0(
    '{
        u_account.ram_read_row[0].tag,
        u_instrument.ram_read_row[0].tag,
        u_session.ram_read_row[0].tag,
        u_global.ram_read_row[0].tag
    }
    ),
    .read_tag_1(
    '{
        u_account.ram_read_row[1].tag,
        u_instrument.ram_read_row[1].tag,
        u_session.ram_read_row[1].tag,
        u_global.ram_read_row[1].tag
    }
    ),
    .read_epoch(
    '{u_account.epoch_s1, u_instrument.epoch_s1, u_session.epoch_s1, u_global.epoch_s1}
    ),
    .static_global_read(static_global_limits.rd_en),
    .rate_global_read(rate_global_limits.rd_en),
    .static_global_epoch(static_global_limits.rd_epoch),
    .rate_global_epoch(rate_global_limits.rd_epoch),
    .command_valid(instrument_command.req_valid),
    .command_ready(instrument_command.req_ready),
    .command_op(instrument_command.req_op),
    .command_id(instrument_command.req_id),
    .readback_valid(readback.req_valid),
    .readback_ready(readback.req_ready),
    .readback_table(readback.req_table)
);
