// Indirect table commands: checks, owner selection, staging and the configuration request.
module ask_csr_table
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_POLICERS = 4096
) (
    input logic clk,
    input logic rst_n,

    // FIRMWARE SIDE
    input  logic                       csr_table_command_valid,  // accepted TBL_CMD write
    input  logic     [            3:0] csr_table_command_table,
    input  logic                       csr_table_command_write,
    input  logic     [CFG_INDEX_W-1:0] csr_table_index,
    input  logic     [ CFG_DATA_W-1:0] csr_table_data,
    output logic                       table_csr_request_ok,
    output logic                       table_csr_staged,         // a write to a shadowed table
    output cfg_req_t                   table_csr_stage,
    output logic                       table_csr_ready,
    output logic                       table_csr_busy,
    output logic                       table_csr_error,
    output logic                       table_csr_pending,
    output logic     [            8:0] table_csr_command,
    output logic                       table_csr_read_valid,
    output logic     [ CFG_DATA_W-1:0] table_csr_read_data,

    // REPLAY
    input cfg_req_t commit_table_replay,

    // TABLE OWNERS
    output cfg_req_t                  csr_all_cfg_req,
    input  cfg_rsp_t [NUM_OWNERS-1:0] unit_csr_cfg_rsp,
    input  logic                      stat_csr_init_done
);

  // COMMAND CHECKS
  logic [3:0] command_table;
  logic command_write;
  logic command_known;
  logic command_read_only;
  logic command_in_range;
  logic [2:0] command_owner;

  assign command_table = csr_table_command_table;
  assign command_write = csr_table_command_write;

  function automatic logic index_in_range(input logic [3:0] table_number,
                                          input logic [CFG_INDEX_W-1:0] index);
    logic in_range;
    case (cfg_table_e'(table_number))
      TBL_MEMBER, TBL_TERMINAL, TBL_AGG_CFG, TBL_AGG_STATE: begin
        in_range = 32'(index) < TERMS_PER_PORT * NUM_PORTS;
      end
      TBL_VLAN: in_range = 32'(index) < NUM_VLANS;
      TBL_POL_CFG, TBL_POL_STATE: in_range = 32'(index) < NUM_POLICERS;
      TBL_QUEUE_ADM, TBL_QUEUE_SCH, TBL_QUEUE_DEPTH: in_range = 32'(index) < NUM_QUEUES;
      TBL_GROUP_ADM, TBL_GROUP_SCALE, TBL_GROUP_DEPTH: in_range = 32'(index) < NUM_GROUPS;
      TBL_PROFILE, TBL_DEMAND: begin
        in_range = (32'(index >> ALLOC_W) < NUM_PORTS) &&
            (32'(index[ALLOC_W-1:0]) < ALLOCS_PER_PORT);
      end
      default: in_range = 1'b0;
    endcase
    return in_range;
  endfunction

  function automatic logic [2:0] table_owner(input logic [3:0] table_number);
    logic [2:0] owner;
    case (cfg_table_e'(table_number))
      TBL_MEMBER: owner = 3'(OWN_ING);
      TBL_VLAN: owner = 3'(OWN_CLS);
      TBL_POL_CFG, TBL_POL_STATE, TBL_AGG_CFG, TBL_AGG_STATE: owner = 3'(OWN_POL);
      TBL_QUEUE_ADM, TBL_GROUP_ADM, TBL_QUEUE_DEPTH, TBL_GROUP_DEPTH: owner = 3'(OWN_QM);
      TBL_QUEUE_SCH: owner = 3'(OWN_SCH);
      TBL_PROFILE, TBL_GROUP_SCALE: owner = 3'(OWN_MAP);
      TBL_DEMAND: owner = 3'(OWN_DEM);
      TBL_TERMINAL: owner = 3'(OWN_TL);
      default: owner = 3'(OWN_ING);
    endcase
    return owner;
  endfunction

  assign command_known = (command_table <= TBL_AGG_STATE);
  assign command_read_only = cfg_table_e'(command_table) inside {TBL_DEMAND, TBL_QUEUE_DEPTH,
                                                                 TBL_GROUP_DEPTH, TBL_POL_STATE,
                                                                 TBL_AGG_STATE};
  assign command_in_range = index_in_range(command_table, csr_table_index);
  assign command_owner = table_owner(command_table);

  // A VLAN row naming a policer the build does not have is refused, not wrapped.
  logic command_policer_missing;
  assign command_policer_missing = command_write && (cfg_table_e'(command_table) == TBL_VLAN) &&
      (32'(csr_table_data[POL_W-1:0]) >= NUM_POLICERS);

  assign table_csr_request_ok = command_known && command_in_range &&
      !(command_write && command_read_only) && !command_policer_missing;

  // STAGING
  logic command_staged;

  assign command_staged = command_write && (cfg_table_e'(command_table) inside {TBL_POL_CFG,
      TBL_PROFILE, TBL_GROUP_SCALE, TBL_TERMINAL, TBL_AGG_CFG});
  assign table_csr_staged = command_staged;
  assign table_csr_stage = '{
          valid: csr_table_command_valid && command_staged,
          write: 1'b1,
          table_id: cfg_table_e'(command_table),
          index: csr_table_index,
          data: csr_table_data
      };

  // OWNER REQUEST
  logic tables_ready;
  logic table_busy;
  logic table_error;
  logic command_pending;
  logic [2:0] pending_owner;
  cfg_rsp_t owner_response;

  always_comb begin
    tables_ready = stat_csr_init_done;
    for (int o = 0; o < NUM_OWNERS; o++) begin
      tables_ready &= unit_csr_cfg_rsp[o].init_done;
    end
  end

  assign owner_response = unit_csr_cfg_rsp[pending_owner];

  // The owner's own init flag is already part of tables_ready
  logic owner_init_unused;
  assign owner_init_unused = owner_response.init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_error <= 1'b0;
      table_csr_command <= '0;
      command_pending <= 1'b0;
      pending_owner <= '0;
      csr_all_cfg_req <= '0;
    end else begin
      if (csr_table_command_valid && command_staged) begin
        table_error <= 1'b0;
        table_csr_command <= {command_write, 4'd0, command_table};
      end else if (csr_table_command_valid) begin
        table_busy <= 1'b1;
        table_error <= 1'b0;
        table_csr_command <= {command_write, 4'd0, command_table};
        pending_owner <= command_owner;
        csr_all_cfg_req.write <= command_write;
        csr_all_cfg_req.table_id <= cfg_table_e'(command_table);
        csr_all_cfg_req.index <= csr_table_index;
        csr_all_cfg_req.data <= csr_table_data;
        if (tables_ready) begin
          csr_all_cfg_req.valid <= 1'b1;
        end else begin
          command_pending <= 1'b1;
        end
      end else if (commit_table_replay.valid) begin
        pending_owner <= table_owner(commit_table_replay.table_id);
        csr_all_cfg_req <= commit_table_replay;
        csr_all_cfg_req.valid <= tables_ready;
        command_pending <= !tables_ready;
      end else if (command_pending && tables_ready) begin
        command_pending <= 1'b0;
        csr_all_cfg_req.valid <= 1'b1;
      end else if (csr_all_cfg_req.valid && owner_response.ack) begin
        csr_all_cfg_req.valid <= 1'b0;
        table_busy <= 1'b0;
        // Replayed rows only set the error, so it still shows a refused row after the apply
        table_error <= table_busy ? owner_response.error : (table_error || owner_response.error);
      end
    end
  end

  assign table_csr_ready = tables_ready;
  assign table_csr_busy = table_busy;
  assign table_csr_error = table_error;
  assign table_csr_pending = command_pending;

  // READ RESULT
  assign table_csr_read_valid = csr_all_cfg_req.valid && owner_response.ack &&
      !csr_all_cfg_req.write;
  assign table_csr_read_data = owner_response.rdata;

endmodule
