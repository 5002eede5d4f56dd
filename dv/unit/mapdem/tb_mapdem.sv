// Testbench top: the mapper and the demand tracker side by side on one configuration bus.
module tb_mapdem
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic clk,
    input logic rst_n,

    // TIMEBASE
    input logic                  frame_start,
    input logic                  pass_start,
    input logic [FRAME_NO_W-1:0] frame_number,

    // SWEEP AND BUDGET
    input logic sweep_valid,
    input logic [PORT_W-1:0] sweep_port,
    input logic [ALLOC_W-1:0] sweep_alloc,
    input logic [FRAME_NO_W-1:0] sweep_frame,
    output logic request_valid,
    output logic request_active,
    output logic [TERM_W-1:0] request_terminal,
    output logic request_report_req,
    output logic [6:0] request_frames_left,
    output logic [BUDGET_W-1:0] request_budget,
    output logic [BUDGET_W+1:0] request_guaranteed,
    output logic [GRANT_WORDS_W-1:0] request_poll,
    output logic [BUDGET_W-1:0] request_assured_budget,
    output logic [GRANT_WORDS_W-1:0] request_non_assured,
    output logic [GRANT_WORDS_W-1:0] request_best_effort,
    output logic [WEIGHT_W-1:0] request_weight,
    output logic [GRANT_WORDS_W-1:0] request_maximum,
    input logic budget_valid,
    input logic [PORT_W-1:0] budget_port,
    input logic [ALLOC_W-1:0] budget_alloc,
    input logic [BUDGET_W-1:0] budget_remaining,
    input logic [BUDGET_W-1:0] budget_assured_remaining,
    input logic budget_poll_missed,
    input logic [NUM_PORTS*TERMS_PER_PORT-1:0] suppressed,
    output logic map_read_valid,
    input logic [NUM_GROUPS*BYTES_W-1:0] group_yellow,
    input logic demand_from_tb,  // the mapper takes tb_demand
    input logic tb_demand_valid,
    input logic [DEMAND_W-1:0] tb_demand,

    // DEMAND EVENTS
    input  logic [              NUM_PORTS-1:0] report_valid,
    input  logic [      NUM_PORTS*ALLOC_W-1:0] report_alloc,
    input  logic [  NUM_PORTS*FRAME_TAG_W-1:0] report_tag,
    input  logic [     NUM_PORTS*DEMAND_W-1:0] report_words,
    output logic [              NUM_PORTS-1:0] report_ignored,
    input  logic [              NUM_PORTS-1:0] used_valid,
    input  logic [      NUM_PORTS*ALLOC_W-1:0] used_alloc,
    input  logic [  NUM_PORTS*FRAME_TAG_W-1:0] used_tag,
    input  logic [NUM_PORTS*GRANT_WORDS_W-1:0] used_words,
    input  logic [NUM_PORTS*GRANT_WORDS_W-1:0] idle_words,
    input  logic [              NUM_PORTS-1:0] charge_valid,
    input  logic [      NUM_PORTS*ALLOC_W-1:0] charge_alloc,
    input  logic [  NUM_PORTS*FRAME_TAG_W-1:0] charge_tag,
    input  logic [              NUM_PORTS-1:0] charge_report_req,
    input  logic [NUM_PORTS*GRANT_WORDS_W-1:0] charge_words,
    input  logic                               read_valid,
    input  logic [                 PORT_W-1:0] read_port,
    input  logic [                ALLOC_W-1:0] read_alloc,
    output logic                               demand_valid,
    output logic [               DEMAND_W-1:0] demand,

    // CONFIGURATION BUS
    input  logic                   cfg_valid,
    input  logic                   cfg_write,
    input  logic [            3:0] cfg_table,
    input  logic [CFG_INDEX_W-1:0] cfg_index,
    input  logic [ CFG_DATA_W-1:0] cfg_data,
    output logic                   map_ack,
    output logic                   map_error,
    output logic                   map_init_done,
    output logic [ CFG_DATA_W-1:0] map_rdata,
    output logic                   dem_ack,
    output logic                   dem_error,
    output logic                   dem_init_done,
    output logic [ CFG_DATA_W-1:0] dem_rdata
);

  sweep_req_t sweep;
  request_t request;
  budget_write_t budget;
  sweep_req_t map_read;
  logic [NUM_PORTS-1:0][TERMS_PER_PORT-1:0] suppressed_rows;
  report_event_t [NUM_PORTS-1:0] reports;
  charge_event_t [NUM_PORTS-1:0] charges;
  used_event_t [NUM_PORTS-1:0] used;
  sweep_req_t read;
  sweep_req_t dem_read;
  logic dem_read_valid;
  logic dem_demand_valid;
  logic [DEMAND_W-1:0] dem_demand;
  logic map_demand_valid;
  logic [DEMAND_W-1:0] map_demand;
  logic [NUM_GROUPS-1:0][BYTES_W-1:0] yellow_rows;
  logic [NUM_PORTS-1:0][GRANT_WORDS_W-1:0] idle_rows;
  cfg_req_t cfg_req;
  cfg_rsp_t map_rsp;
  cfg_rsp_t dem_rsp;

  assign sweep.port = sweep_port;
  assign sweep.alloc = sweep_alloc;
  assign budget.port = budget_port;
  assign budget.alloc = budget_alloc;
  assign budget.remaining = budget_remaining;
  assign budget.assured_remaining = budget_assured_remaining;
  assign budget.poll_missed = budget_poll_missed;
  assign suppressed_rows = suppressed;
  assign read.port = read_port;
  assign read.alloc = read_alloc;
  assign yellow_rows = group_yellow;
  assign idle_rows = idle_words;

  // Reads of the testbench and of the mapper never meet, and both count as pass reads.
  assign dem_read_valid = map_read_valid || read_valid;
  assign dem_read = map_read_valid ? map_read : read;
  assign demand_valid = dem_demand_valid;
  assign demand = dem_demand;
  assign map_demand_valid = demand_from_tb ? tb_demand_valid : dem_demand_valid;
  assign map_demand = demand_from_tb ? tb_demand : dem_demand;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign reports[p].alloc = report_alloc[p*ALLOC_W+:ALLOC_W];
    assign reports[p].frame_tag = report_tag[p*FRAME_TAG_W+:FRAME_TAG_W];
    assign reports[p].words = report_words[p*DEMAND_W+:DEMAND_W];
    assign charges[p].alloc = charge_alloc[p*ALLOC_W+:ALLOC_W];
    assign charges[p].frame_tag = charge_tag[p*FRAME_TAG_W+:FRAME_TAG_W];
    assign charges[p].report_req = charge_report_req[p];
    assign charges[p].words = charge_words[p*GRANT_WORDS_W+:GRANT_WORDS_W];
    assign used[p].alloc = used_alloc[p*ALLOC_W+:ALLOC_W];
    assign used[p].frame_tag = used_tag[p*FRAME_TAG_W+:FRAME_TAG_W];
    assign used[p].words = used_words[p*GRANT_WORDS_W+:GRANT_WORDS_W];
  end

  assign cfg_req.valid = cfg_valid;
  assign cfg_req.write = cfg_write;
  assign cfg_req.table_id = cfg_table_e'(cfg_table);
  assign cfg_req.index = cfg_index;
  assign cfg_req.data = cfg_data;

  assign request_active = request.active;
  assign request_terminal = request.terminal;
  assign request_report_req = request.report_req;
  assign request_frames_left = request.frames_left;
  assign request_budget = request.budget;
  assign request_guaranteed = request.guaranteed;
  assign request_poll = request.poll;
  assign request_assured_budget = request.assured_budget;
  assign request_non_assured = request.non_assured;
  assign request_best_effort = request.best_effort;
  assign request_weight = request.weight;
  assign request_maximum = request.maximum;

  assign map_ack = map_rsp.ack;
  assign map_error = map_rsp.error;
  assign map_init_done = map_rsp.init_done;
  assign map_rdata = map_rsp.rdata;
  assign dem_ack = dem_rsp.ack;
  assign dem_error = dem_rsp.error;
  assign dem_init_done = dem_rsp.init_done;
  assign dem_rdata = dem_rsp.rdata;

  ask_map #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_map (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timer_map_frame_start(frame_start),
      .csr_map_pass_start   (pass_start),
      .dba_map_sweep_valid  (sweep_valid),
      .dba_map_sweep        (sweep),
      .dba_map_frame        (sweep_frame),
      .map_dba_request_valid(request_valid),
      .map_dba_request      (request),
      .dba_map_budget_valid (budget_valid),
      .dba_map_budget       (budget),
      .map_dem_read_valid   (map_read_valid),
      .map_dem_read         (map_read),
      .dem_map_demand_valid (map_demand_valid),
      .dem_map_demand       (map_demand),
      .qm_map_group_yellow  (yellow_rows),
      .tl_map_suppressed    (suppressed_rows),
      .csr_map_cfg_req      (cfg_req),
      .map_csr_cfg_rsp      (map_rsp)
  );

  ask_dem #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_dem_frame_start (frame_start),
      .timer_dem_frame_number(frame_number),
      .ing_dem_report_valid  (report_valid),
      .ing_dem_report        (reports),
      .ing_dem_used_valid    (used_valid),
      .ing_dem_used          (used),
      .csr_dem_idle_words    (idle_rows),
      .tl_dem_charge_valid   (charge_valid),
      .tl_dem_charge         (charges),
      .map_dem_read_valid    (dem_read_valid),
      .map_dem_read          (dem_read),
      .dem_map_demand_valid  (dem_demand_valid),
      .dem_map_demand        (dem_demand),
      .dem_csr_report_ignored(report_ignored),
      .csr_dem_cfg_req       (cfg_req),
      .dem_csr_cfg_rsp       (dem_rsp)
  );

endmodule
