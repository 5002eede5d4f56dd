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
    input logic [FRAME_NO_W-1:0] frame_number,

    // SWEEP AND BUDGET
    input  logic                                sweep_valid,
    input  logic [                  PORT_W-1:0] sweep_port,
    input  logic [                 ALLOC_W-1:0] sweep_alloc,
    input  logic [              FRAME_NO_W-1:0] sweep_frame,
    output logic                                request_valid,
    output logic                                request_active,
    output logic [                  TERM_W-1:0] request_terminal,
    output logic                                request_report_req,
    output logic [                         6:0] request_frames_left,
    output logic [                BUDGET_W-1:0] request_budget,
    output logic [                  BUDGET_W:0] request_guaranteed,
    output logic [           GRANT_WORDS_W-1:0] request_non_assured,
    output logic [           GRANT_WORDS_W-1:0] request_best_effort,
    output logic [                WEIGHT_W-1:0] request_weight,
    output logic [           GRANT_WORDS_W-1:0] request_maximum,
    input  logic                                budget_valid,
    input  logic [                  PORT_W-1:0] budget_port,
    input  logic [                 ALLOC_W-1:0] budget_alloc,
    input  logic [                BUDGET_W-1:0] budget_remaining,
    input  logic [NUM_PORTS*TERMS_PER_PORT-1:0] suppressed,
    output logic                                map_read_valid,

    // DEMAND EVENTS
    input  logic [              NUM_PORTS-1:0] report_valid,
    input  logic [      NUM_PORTS*ALLOC_W-1:0] report_alloc,
    input  logic [  NUM_PORTS*FRAME_TAG_W-1:0] report_tag,
    input  logic [     NUM_PORTS*DEMAND_W-1:0] report_words,
    output logic [              NUM_PORTS-1:0] report_ignored,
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
  cfg_req_t cfg_req;
  cfg_rsp_t map_rsp;
  cfg_rsp_t dem_rsp;

  assign sweep.port = sweep_port;
  assign sweep.alloc = sweep_alloc;
  assign budget.port = budget_port;
  assign budget.alloc = budget_alloc;
  assign budget.remaining = budget_remaining;
  assign suppressed_rows = suppressed;
  assign read.port = read_port;
  assign read.alloc = read_alloc;
  assign used = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign reports[p].alloc = report_alloc[p*ALLOC_W+:ALLOC_W];
    assign reports[p].frame_tag = report_tag[p*FRAME_TAG_W+:FRAME_TAG_W];
    assign reports[p].words = report_words[p*DEMAND_W+:DEMAND_W];
    assign charges[p].alloc = charge_alloc[p*ALLOC_W+:ALLOC_W];
    assign charges[p].frame_tag = charge_tag[p*FRAME_TAG_W+:FRAME_TAG_W];
    assign charges[p].report_req = charge_report_req[p];
    assign charges[p].words = charge_words[p*GRANT_WORDS_W+:GRANT_WORDS_W];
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
      .dba_map_sweep_valid  (sweep_valid),
      .dba_map_sweep        (sweep),
      .dba_map_frame        (sweep_frame),
      .map_dba_request_valid(request_valid),
      .map_dba_request      (request),
      .dba_map_budget_valid (budget_valid),
      .dba_map_budget       (budget),
      .map_dem_read_valid   (map_read_valid),
      .map_dem_read         (map_read),
      .dem_map_demand_valid (demand_valid),
      .dem_map_demand       (demand),
      .qm_map_group_yellow  ('0),
      .tl_map_suppressed    (suppressed_rows),
      .csr_map_cfg_req      (cfg_req),
      .map_csr_cfg_rsp      (map_rsp)
  );

  // The mapper reads no demand yet, so the testbench reads it directly.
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
      .ing_dem_used_valid    ('0),
      .ing_dem_used          (used),
      .tl_dem_charge_valid   (charge_valid),
      .tl_dem_charge         (charges),
      .map_dem_read_valid    (read_valid),
      .map_dem_read          (read),
      .dem_map_demand_valid  (demand_valid),
      .dem_map_demand        (demand),
      .dem_csr_report_ignored(report_ignored),
      .csr_dem_cfg_req       (cfg_req),
      .dem_csr_cfg_rsp       (dem_rsp)
  );

endmodule
