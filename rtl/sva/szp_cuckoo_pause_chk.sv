// Instrument command pause checks

module szp_cuckoo_pause_chk (
    input logic clk,
    input logic rst,
    input logic command_pausing,
    input logic command_reading,
    input logic chain_idle
);

  logic [2:0] pause_cycles;

  always_ff @(posedge clk) begin
    if (rst || !command_pausing) pause_cycles <= '0;
    else if (pause_cycles != '1) pause_cycles <= pause_cycles + 1'b1;
  end

  // A step that started before the command ends within the pause
  assert property (@(posedge clk) disable iff (rst) command_pausing |-> pause_cycles < 3'd4)
  else $error("szp_lookup_instr: command paused for more than four cycles");

  // No step runs while the command reads its buckets or decides
  assert property (@(posedge clk) disable iff (rst) command_reading |-> chain_idle)
  else $error("szp_lookup_instr: chain step while a command reads or decides");

endmodule

bind szp_lookup_instr szp_cuckoo_pause_chk u_pause_chk (
    .clk            (clk),
    .rst            (rst),
    .command_pausing(state == CMD_PAUSE),
    .command_reading(state == CMD_LOOKUP || state == CMD_WAIT || state == CMD_DECIDE),
    .chain_idle     (chain_idle)
);
