// Order table and execution lane boundary

interface szp_order_exec_if (
    input logic clk
);
  import szp_pkg::*;
  import szp_order_pkg::*;

  // Execution lane read of both halves, address at S and data at S+1
  logic rd_en;
  logic [HANDLE_W-1:0] rd_handle;
  order_half_t rd_order;
  exec_half_t rd_exec;

  // Table writes at L. The order write takes effect only when the decision
  // accepts its record.
  order_write_t order_write;
  exec_write_t exec_write;

  // Order that became terminal at L
  logic free_valid;
  logic [SESSION_W-1:0] free_session;
  logic [COID_W-1:0] free_coid;
  logic [HANDLE_W-1:0] free_handle;
  logic [GEN_W-1:0] free_generation;

  // Lane records by stage, for forwarding
  order_fwd_t order_fwd[1:ORDER_LAST];
  exec_fwd_t exec_fwd[1:EXEC_LAST];

  modport table_port(
      input rd_en,
      input rd_handle,
      output rd_order,
      output rd_exec,
      output order_write,
      input exec_write,
      input free_valid,
      input free_session,
      input free_coid,
      input free_handle,
      input free_generation,
      output order_fwd,
      input exec_fwd
  );
  modport exec(
      output rd_en,
      output rd_handle,
      input rd_order,
      input rd_exec,
      input order_write,
      output exec_write,
      output free_valid,
      output free_session,
      output free_coid,
      output free_handle,
      output free_generation,
      input order_fwd,
      output exec_fwd
  );
endinterface
