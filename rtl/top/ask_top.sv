// Askeaton-DBA top level: frame path, grant path and control.
module ask_top
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_POLICERS = 4096,
    parameter int unsigned NUM_CELLS = 8192
) (
    input logic clk,
    input logic rst_n,

    // FRAMER UPSTREAM
    input logic [NUM_PORTS-1:0]                  framer_ing_valid,
    input logic [NUM_PORTS-1:0][            1:0] framer_ing_kind,
    input logic [NUM_PORTS-1:0]                  framer_ing_sof,
    input logic [NUM_PORTS-1:0]                  framer_ing_eof,
    input logic [NUM_PORTS-1:0][            1:0] framer_ing_last_bytes,
    input logic [NUM_PORTS-1:0]                  framer_ing_fcs_error,
    input logic [NUM_PORTS-1:0][     TERM_W-1:0] framer_ing_terminal,
    input logic [NUM_PORTS-1:0][    ALLOC_W-1:0] framer_ing_alloc,
    input logic [NUM_PORTS-1:0][FRAME_TAG_W-1:0] framer_ing_frame_tag,
    input logic [NUM_PORTS-1:0][           31:0] framer_ing_data,

    // GRANT RECORDS
    output logic [NUM_PORTS-1:0]                    tl_framer_grant_valid,
    input  logic [NUM_PORTS-1:0]                    tl_framer_grant_ready,
    output logic [NUM_PORTS-1:0][      ALLOC_W-1:0] tl_framer_grant_alloc,
    output logic [NUM_PORTS-1:0][   WORD_POS_W-1:0] tl_framer_grant_start,
    output logic [NUM_PORTS-1:0][GRANT_WORDS_W-1:0] tl_framer_grant_size,
    output logic [NUM_PORTS-1:0]                    tl_framer_grant_report_req,
    output logic [NUM_PORTS-1:0]                    tl_framer_grant_quiet,
    output logic [NUM_PORTS-1:0]                    tl_framer_grant_last,
    output logic [NUM_PORTS-1:0]                    tl_framer_grant_fallback,

    // BURST CONTROL
    output logic [NUM_PORTS-1:0]             tl_framer_burst_reset,
    output logic [NUM_PORTS-1:0]             tl_framer_burst_window,
    output logic [NUM_PORTS-1:0][TERM_W-1:0] tl_framer_burst_terminal,
    output logic [NUM_PORTS-1:0]             tl_framer_rate_low,

    // FRAME TIMING
    output logic frame_start,

    // UPLINK
    output logic [ BEAT_BITS-1:0] m_axis_tdata,
    output logic [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,

    // CONTROL
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq
);

  // TIMEBASE
  logic [NOW_W-1:0] timer_all_now;
  logic timer_all_frame_start;
  logic [FRAME_CYCLE_W-1:0] timer_all_frame_cycle;
  logic [FRAME_NO_W-1:0] timer_all_frame_number;

  // CONTROL
  logic csr_all_pass_start;
  cfg_req_t csr_all_cfg_req;
  cfg_regs_t csr_all_regs;
  cfg_rsp_t [NUM_OWNERS-1:0] unit_csr_cfg_rsp;
  cfg_rsp_t [NUM_PORTS-1:0] ing_csr_cfg_rsp;
  cfg_rsp_t [NUM_PORTS-1:0] tl_csr_cfg_rsp;
  status_events_t unit_csr_status;

  // FRAME PATH
  framer_word_t [NUM_PORTS-1:0] framer_ing_word;
  logic [NUM_PORTS-1:0] ing_cls_desc_valid;
  frame_desc_t [NUM_PORTS-1:0] ing_cls_desc;
  logic [NUM_PORTS-1:0] ing_buf_cell_req_valid;
  cell_req_t [NUM_PORTS-1:0] ing_buf_cell_req;
  logic [NUM_PORTS-1:0] buf_ing_cell_rsp_valid;
  cell_rsp_t [NUM_PORTS-1:0] buf_ing_cell_rsp;
  logic [NUM_PORTS-1:0] ing_buf_row_valid;
  logic [NUM_PORTS-1:0] buf_ing_row_ready;
  row_write_t [NUM_PORTS-1:0] ing_buf_row;
  logic [NUM_PORTS-1:0] ing_buf_reclaim_valid;
  reclaim_req_t [NUM_PORTS-1:0] ing_buf_reclaim;
  ing_event_t [NUM_PORTS-1:0] ing_csr_event;

  logic cls_pol_op_valid;
  pol_op_t cls_pol_op;
  logic cls_qm_desc_valid;
  cls_desc_t cls_qm_desc;
  logic pol_qm_result_valid;
  pol_result_t pol_qm_result;

  logic qm_buf_reclaim_valid;
  reclaim_req_t qm_buf_reclaim;
  logic qm_sch_admit_valid;
  admit_event_t qm_sch_admit;
  logic sch_qm_pop_valid;
  logic [QUEUE_W-1:0] sch_qm_pop_queue;
  logic qm_sch_pop_valid;
  egress_desc_t qm_sch_pop_desc;
  logic sch_qm_release_valid;
  release_event_t sch_qm_release;
  logic [NUM_GROUPS-1:0][BYTES_W-1:0] qm_map_group_yellow;

  logic sch_buf_read_valid;
  logic buf_sch_read_ready;
  read_cmd_t sch_buf_read;
  logic buf_sch_row_valid;
  logic sch_buf_row_ready;
  read_row_t buf_sch_row;
  logic [CELL_W:0] buf_csr_free_cells;

  // GRANT PATH
  logic [NUM_PORTS-1:0] ing_dem_report_valid;
  report_event_t [NUM_PORTS-1:0] ing_dem_report;
  logic [NUM_PORTS-1:0] ing_dem_used_valid;
  used_event_t [NUM_PORTS-1:0] ing_dem_used;
  logic [NUM_PORTS-1:0] ing_tl_delim_valid;
  delim_event_t [NUM_PORTS-1:0] ing_tl_delim;

  logic dba_map_sweep_valid;
  sweep_req_t dba_map_sweep;
  logic [FRAME_NO_W-1:0] dba_map_frame;
  logic map_dba_request_valid;
  request_t map_dba_request;
  logic dba_map_budget_valid;
  budget_write_t dba_map_budget;
  logic map_dem_read_valid;
  sweep_req_t map_dem_read;
  logic dem_map_demand_valid;
  logic [DEMAND_W-1:0] dem_map_demand;
  logic dba_tl_write_valid;
  map_write_t dba_tl_write;
  logic dba_tl_done_valid;
  map_done_t dba_tl_done;
  logic [NUM_PORTS-1:0] dba_csr_clipped;
  logic [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles;
  logic [NUM_PORTS-1:0] tl_dem_charge_valid;
  charge_event_t [NUM_PORTS-1:0] tl_dem_charge;
  logic [NUM_PORTS-1:0][TERMS_PER_PORT-1:0] tl_map_suppressed;
  logic [NUM_PORTS-1:0] tl_csr_pass_late;
  logic [NUM_PORTS-1:0] tl_csr_delim_fault;
  logic [NUM_PORTS-1:0] tl_csr_ranging;
  logic [NUM_PORTS-1:0] tl_csr_drift;
  logic [NUM_PORTS-1:0] tl_csr_handover_cut;
  drift_limit_t [NUM_PORTS-1:0] csr_tl_drift_limit;
  tl_pops_t [NUM_PORTS-1:0] csr_tl_pops;
  tl_queues_t [NUM_PORTS-1:0] tl_csr_queues;
  logic [NUM_PORTS-1:0] dem_csr_report_ignored;
  logic cls_csr_vlan_invalid;
  logic qm_csr_admit_drop;
  logic qm_csr_red_drop;

  // STATISTICS
  logic csr_stat_cmd_valid;
  stat_cmd_t csr_stat_cmd;
  logic stat_csr_done;
  logic [STAT_DATA_WORDS-1:0][31:0] stat_csr_data;
  logic stat_csr_init_done;

  assign frame_start = timer_all_frame_start;

  // FRAME TIMER
  ask_tl_timer u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_all_now         (timer_all_now),
      .timer_all_frame_start (timer_all_frame_start),
      .timer_all_frame_cycle (timer_all_frame_cycle),
      .timer_all_frame_number(timer_all_frame_number)
  );

  // INGRESS PARSERS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign framer_ing_word[p] = '{
            kind: framer_kind_e'(framer_ing_kind[p]),
            sof: framer_ing_sof[p],
            eof: framer_ing_eof[p],
            last_bytes: framer_ing_last_bytes[p],
            fcs_error: framer_ing_fcs_error[p],
            terminal: framer_ing_terminal[p],
            alloc: framer_ing_alloc[p],
            frame_tag: framer_ing_frame_tag[p],
            data: framer_ing_data[p]
        };

    ask_ing #(
        .PORT(p)
    ) u_ing (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .timer_ing_now         (timer_all_now),
        .csr_ing_regs          (csr_all_regs.port[p]),
        .framer_ing_valid      (framer_ing_valid[p]),
        .framer_ing_word       (framer_ing_word[p]),
        .ing_cls_desc_valid    (ing_cls_desc_valid[p]),
        .ing_cls_desc          (ing_cls_desc[p]),
        .ing_buf_cell_req_valid(ing_buf_cell_req_valid[p]),
        .ing_buf_cell_req      (ing_buf_cell_req[p]),
        .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid[p]),
        .buf_ing_cell_rsp      (buf_ing_cell_rsp[p]),
        .ing_buf_row_valid     (ing_buf_row_valid[p]),
        .buf_ing_row_ready     (buf_ing_row_ready[p]),
        .ing_buf_row           (ing_buf_row[p]),
        .ing_buf_reclaim_valid (ing_buf_reclaim_valid[p]),
        .ing_buf_reclaim       (ing_buf_reclaim[p]),
        .ing_dem_report_valid  (ing_dem_report_valid[p]),
        .ing_dem_report        (ing_dem_report[p]),
        .ing_dem_used_valid    (ing_dem_used_valid[p]),
        .ing_dem_used          (ing_dem_used[p]),
        .ing_tl_delim_valid    (ing_tl_delim_valid[p]),
        .ing_tl_delim          (ing_tl_delim[p]),
        .ing_csr_event         (ing_csr_event[p]),
        .csr_ing_cfg_req       (csr_all_cfg_req),
        .ing_csr_cfg_rsp       (ing_csr_cfg_rsp[p])
    );

    ask_tl #(
        .PORT           (p),
        .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
    ) u_tl (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .timer_tl_frame_start      (timer_all_frame_start),
        .timer_tl_frame_cycle      (timer_all_frame_cycle),
        .timer_tl_frame_number     (timer_all_frame_number),
        .csr_tl_regs               (csr_all_regs.port[p]),
        .csr_tl_handover_cycle     (csr_all_regs.handover_cycle),
        .dba_tl_write_valid        (dba_tl_write_valid),
        .dba_tl_write              (dba_tl_write),
        .dba_tl_done_valid         (dba_tl_done_valid),
        .dba_tl_done               (dba_tl_done),
        .tl_framer_grant_valid     (tl_framer_grant_valid[p]),
        .tl_framer_grant_ready     (tl_framer_grant_ready[p]),
        .tl_framer_grant_alloc     (tl_framer_grant_alloc[p]),
        .tl_framer_grant_start     (tl_framer_grant_start[p]),
        .tl_framer_grant_size      (tl_framer_grant_size[p]),
        .tl_framer_grant_report_req(tl_framer_grant_report_req[p]),
        .tl_framer_grant_quiet     (tl_framer_grant_quiet[p]),
        .tl_framer_grant_last      (tl_framer_grant_last[p]),
        .tl_framer_grant_fallback  (tl_framer_grant_fallback[p]),
        .tl_framer_burst_reset     (tl_framer_burst_reset[p]),
        .tl_framer_burst_window    (tl_framer_burst_window[p]),
        .tl_framer_burst_terminal  (tl_framer_burst_terminal[p]),
        .tl_framer_rate_low        (tl_framer_rate_low[p]),
        .ing_tl_delim_valid        (ing_tl_delim_valid[p]),
        .ing_tl_delim              (ing_tl_delim[p]),
        .tl_dem_charge_valid       (tl_dem_charge_valid[p]),
        .tl_dem_charge             (tl_dem_charge[p]),
        .tl_map_suppressed         (tl_map_suppressed[p]),
        .tl_csr_pass_late          (tl_csr_pass_late[p]),
        .tl_csr_delim_fault        (tl_csr_delim_fault[p]),
        .tl_csr_ranging            (tl_csr_ranging[p]),
        .tl_csr_drift              (tl_csr_drift[p]),
        .tl_csr_handover_cut       (tl_csr_handover_cut[p]),
        .csr_tl_drift_limit        (csr_tl_drift_limit[p]),
        .csr_tl_pops               (csr_tl_pops[p]),
        .tl_csr_queues             (tl_csr_queues[p]),
        .csr_tl_cfg_req            (csr_all_cfg_req),
        .tl_csr_cfg_rsp            (tl_csr_cfg_rsp[p])
    );
  end

  // CLASSIFIER
  ask_cls #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_POLICERS(NUM_POLICERS)
  ) u_cls (
      .clk                 (clk),
      .rst_n               (rst_n),
      .timer_cls_now       (timer_all_now),
      .ing_cls_desc_valid  (ing_cls_desc_valid),
      .ing_cls_desc        (ing_cls_desc),
      .cls_pol_op_valid    (cls_pol_op_valid),
      .cls_pol_op          (cls_pol_op),
      .cls_qm_desc_valid   (cls_qm_desc_valid),
      .cls_qm_desc         (cls_qm_desc),
      .cls_csr_vlan_invalid(cls_csr_vlan_invalid),
      .csr_cls_cfg_req     (csr_all_cfg_req),
      .cls_csr_cfg_rsp     (unit_csr_cfg_rsp[OWN_CLS])
  );

  // POLICER
  ask_pol #(
      .NUM_POLICERS  (NUM_POLICERS),
      .NUM_AGGREGATES(TERMS_PER_PORT * NUM_PORTS)
  ) u_pol (
      .clk                (clk),
      .rst_n              (rst_n),
      .timer_pol_now      (timer_all_now),
      .cls_pol_op_valid   (cls_pol_op_valid),
      .cls_pol_op         (cls_pol_op),
      .pol_qm_result_valid(pol_qm_result_valid),
      .pol_qm_result      (pol_qm_result),
      .csr_pol_cfg_req    (csr_all_cfg_req),
      .pol_csr_cfg_rsp    (unit_csr_cfg_rsp[OWN_POL])
  );

  // QUEUES AND ADMISSION
  ask_qm #(
      .NUM_CELLS(NUM_CELLS)
  ) u_qm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_qm_reserve_cells(csr_all_regs.reserve_cells),
      .cls_qm_desc_valid   (cls_qm_desc_valid),
      .cls_qm_desc         (cls_qm_desc),
      .pol_qm_result_valid (pol_qm_result_valid),
      .pol_qm_result       (pol_qm_result),
      .qm_buf_reclaim_valid(qm_buf_reclaim_valid),
      .qm_buf_reclaim      (qm_buf_reclaim),
      .qm_sch_admit_valid  (qm_sch_admit_valid),
      .qm_sch_admit        (qm_sch_admit),
      .sch_qm_pop_valid    (sch_qm_pop_valid),
      .sch_qm_pop_queue    (sch_qm_pop_queue),
      .qm_sch_pop_valid    (qm_sch_pop_valid),
      .qm_sch_pop_desc     (qm_sch_pop_desc),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .qm_map_group_yellow (qm_map_group_yellow),
      .qm_csr_admit_drop   (qm_csr_admit_drop),
      .qm_csr_red_drop     (qm_csr_red_drop),
      .csr_qm_cfg_req      (csr_all_cfg_req),
      .qm_csr_cfg_rsp      (unit_csr_cfg_rsp[OWN_QM])
  );

  // CELL BUFFER
  ask_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_buf_cell_req_valid(ing_buf_cell_req_valid),
      .ing_buf_cell_req      (ing_buf_cell_req),
      .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid),
      .buf_ing_cell_rsp      (buf_ing_cell_rsp),
      .ing_buf_row_valid     (ing_buf_row_valid),
      .buf_ing_row_ready     (buf_ing_row_ready),
      .ing_buf_row           (ing_buf_row),
      .ing_buf_reclaim_valid (ing_buf_reclaim_valid),
      .ing_buf_reclaim       (ing_buf_reclaim),
      .qm_buf_reclaim_valid  (qm_buf_reclaim_valid),
      .qm_buf_reclaim        (qm_buf_reclaim),
      .sch_buf_read_valid    (sch_buf_read_valid),
      .buf_sch_read_ready    (buf_sch_read_ready),
      .sch_buf_read          (sch_buf_read),
      .buf_sch_row_valid     (buf_sch_row_valid),
      .sch_buf_row_ready     (sch_buf_row_ready),
      .buf_sch_row           (buf_sch_row),
      .buf_csr_free_cells    (buf_csr_free_cells)
  );

  // UPLINK SCHEDULER
  ask_sch u_sch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_sch_uplink_25g  (csr_all_regs.uplink_25g),
      .qm_sch_admit_valid  (qm_sch_admit_valid),
      .qm_sch_admit        (qm_sch_admit),
      .sch_qm_pop_valid    (sch_qm_pop_valid),
      .sch_qm_pop_queue    (sch_qm_pop_queue),
      .qm_sch_pop_valid    (qm_sch_pop_valid),
      .qm_sch_pop_desc     (qm_sch_pop_desc),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .sch_buf_read_valid  (sch_buf_read_valid),
      .buf_sch_read_ready  (buf_sch_read_ready),
      .sch_buf_read        (sch_buf_read),
      .buf_sch_row_valid   (buf_sch_row_valid),
      .sch_buf_row_ready   (sch_buf_row_ready),
      .buf_sch_row         (buf_sch_row),
      .sch_mac_tdata       (m_axis_tdata),
      .sch_mac_tkeep       (m_axis_tkeep),
      .sch_mac_tlast       (m_axis_tlast),
      .sch_mac_tvalid      (m_axis_tvalid),
      .mac_sch_tready      (m_axis_tready),
      .csr_sch_cfg_req     (csr_all_cfg_req),
      .sch_csr_cfg_rsp     (unit_csr_cfg_rsp[OWN_SCH])
  );

  // DEMAND TRACKER
  logic [NUM_PORTS-1:0][GRANT_WORDS_W-1:0] csr_dem_idle_words;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_idle_words
    assign csr_dem_idle_words[p] = csr_all_regs.port[p].idle_words;
  end

  ask_dem #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_dem_frame_start (timer_all_frame_start),
      .timer_dem_frame_number(timer_all_frame_number),
      .ing_dem_report_valid  (ing_dem_report_valid),
      .ing_dem_report        (ing_dem_report),
      .ing_dem_used_valid    (ing_dem_used_valid),
      .ing_dem_used          (ing_dem_used),
      .csr_dem_idle_words    (csr_dem_idle_words),
      .tl_dem_charge_valid   (tl_dem_charge_valid),
      .tl_dem_charge         (tl_dem_charge),
      .map_dem_read_valid    (map_dem_read_valid),
      .map_dem_read          (map_dem_read),
      .dem_map_demand_valid  (dem_map_demand_valid),
      .dem_map_demand        (dem_map_demand),
      .dem_csr_report_ignored(dem_csr_report_ignored),
      .csr_dem_cfg_req       (csr_all_cfg_req),
      .dem_csr_cfg_rsp       (unit_csr_cfg_rsp[OWN_DEM])
  );

  // GRANT-REQUEST MAPPER
  ask_map #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_map (
      .clk                  (clk),
      .rst_n                (rst_n),
      .timer_map_frame_start(timer_all_frame_start),
      .csr_map_pass_start   (csr_all_pass_start),
      .dba_map_sweep_valid  (dba_map_sweep_valid),
      .dba_map_sweep        (dba_map_sweep),
      .dba_map_frame        (dba_map_frame),
      .map_dba_request_valid(map_dba_request_valid),
      .map_dba_request      (map_dba_request),
      .dba_map_budget_valid (dba_map_budget_valid),
      .dba_map_budget       (dba_map_budget),
      .map_dem_read_valid   (map_dem_read_valid),
      .map_dem_read         (map_dem_read),
      .dem_map_demand_valid (dem_map_demand_valid),
      .dem_map_demand       (dem_map_demand),
      .qm_map_group_yellow  (qm_map_group_yellow),
      .tl_map_suppressed    (tl_map_suppressed),
      .csr_map_cfg_req      (csr_all_cfg_req),
      .map_csr_cfg_rsp      (unit_csr_cfg_rsp[OWN_MAP])
  );

  // ALLOCATION ENGINE
  ask_dba #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dba (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_dba_pass_start    (csr_all_pass_start),
      .timer_dba_frame_cycle (timer_all_frame_cycle),
      .timer_dba_frame_number(timer_all_frame_number),
      .csr_dba_regs          (csr_all_regs),
      .dba_map_sweep_valid   (dba_map_sweep_valid),
      .dba_map_sweep         (dba_map_sweep),
      .dba_map_frame         (dba_map_frame),
      .map_dba_request_valid (map_dba_request_valid),
      .map_dba_request       (map_dba_request),
      .dba_map_budget_valid  (dba_map_budget_valid),
      .dba_map_budget        (dba_map_budget),
      .dba_tl_write_valid    (dba_tl_write_valid),
      .dba_tl_write          (dba_tl_write),
      .dba_tl_done_valid     (dba_tl_done_valid),
      .dba_tl_done           (dba_tl_done),
      .dba_csr_clipped       (dba_csr_clipped),
      .dba_csr_pass_cycles   (dba_csr_pass_cycles)
  );

  // STATISTICS
  ask_stat #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_stat (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cls_stat_desc_valid  (cls_qm_desc_valid),
      .cls_stat_desc        (cls_qm_desc),
      .pol_stat_result_valid(pol_qm_result_valid),
      .pol_stat_result      (pol_qm_result),
      .tl_stat_charge_valid (tl_dem_charge_valid),
      .tl_stat_charge       (tl_dem_charge),
      .csr_stat_cmd_valid   (csr_stat_cmd_valid),
      .csr_stat_cmd         (csr_stat_cmd),
      .stat_csr_done        (stat_csr_done),
      .stat_csr_data        (stat_csr_data),
      .stat_csr_init_done   (stat_csr_init_done)
  );

  // CONFIGURATION RESPONSES
  // Membership rows live in each port's parser and terminal rows in each port's
  // timeline; only the instance that owns the index acknowledges.
  always_comb begin
    unit_csr_cfg_rsp[OWN_ING] = '0;
    unit_csr_cfg_rsp[OWN_ING].init_done = 1'b1;
    unit_csr_cfg_rsp[OWN_TL] = '0;
    unit_csr_cfg_rsp[OWN_TL].init_done = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      unit_csr_cfg_rsp[OWN_ING].init_done &= ing_csr_cfg_rsp[p].init_done;
      unit_csr_cfg_rsp[OWN_ING].ack |= ing_csr_cfg_rsp[p].ack;
      unit_csr_cfg_rsp[OWN_ING].error |= ing_csr_cfg_rsp[p].ack & ing_csr_cfg_rsp[p].error;
      unit_csr_cfg_rsp[OWN_ING].rdata |= ing_csr_cfg_rsp[p].ack ? ing_csr_cfg_rsp[p].rdata : '0;
      unit_csr_cfg_rsp[OWN_TL].init_done &= tl_csr_cfg_rsp[p].init_done;
      unit_csr_cfg_rsp[OWN_TL].ack |= tl_csr_cfg_rsp[p].ack;
      unit_csr_cfg_rsp[OWN_TL].error |= tl_csr_cfg_rsp[p].ack & tl_csr_cfg_rsp[p].error;
      unit_csr_cfg_rsp[OWN_TL].rdata |= tl_csr_cfg_rsp[p].ack ? tl_csr_cfg_rsp[p].rdata : '0;
    end
  end

  // STATUS
  always_comb begin
    unit_csr_status = '0;
    unit_csr_status.pass_late[NUM_PORTS-1:0] = tl_csr_pass_late;
    unit_csr_status.clipped[NUM_PORTS-1:0] = dba_csr_clipped;
    unit_csr_status.delim_fault[NUM_PORTS-1:0] = tl_csr_delim_fault;
    unit_csr_status.ranging[NUM_PORTS-1:0] = tl_csr_ranging;
    unit_csr_status.drift[NUM_PORTS-1:0] = tl_csr_drift;
    unit_csr_status.handover_cut[NUM_PORTS-1:0] = tl_csr_handover_cut;
    unit_csr_status.vlan_invalid = cls_csr_vlan_invalid;
    unit_csr_status.admit_drop = qm_csr_admit_drop;
    unit_csr_status.red_drop = qm_csr_red_drop;
  end

  // REGISTERS
  ask_csr #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_POLICERS   (NUM_POLICERS),
      .NUM_CELLS      (NUM_CELLS)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .csr_irq               (irq),
      .csr_all_cfg_req       (csr_all_cfg_req),
      .unit_csr_cfg_rsp      (unit_csr_cfg_rsp),
      .csr_all_regs          (csr_all_regs),
      .csr_tl_drift_limit    (csr_tl_drift_limit),
      .csr_tl_pops           (csr_tl_pops),
      .tl_csr_queues         (tl_csr_queues),
      .timer_csr_frame_start (timer_all_frame_start),
      .timer_csr_frame_cycle (timer_all_frame_cycle),
      .timer_csr_frame_number(timer_all_frame_number),
      .csr_all_pass_start    (csr_all_pass_start),
      .unit_csr_status       (unit_csr_status),
      .ing_csr_event         (ing_csr_event),
      .dem_csr_report_ignored(dem_csr_report_ignored),
      .buf_csr_free_cells    (buf_csr_free_cells),
      .dba_csr_pass_cycles   (dba_csr_pass_cycles),
      .csr_stat_cmd_valid    (csr_stat_cmd_valid),
      .csr_stat_cmd          (csr_stat_cmd),
      .stat_csr_done         (stat_csr_done),
      .stat_csr_data         (stat_csr_data),
      .stat_csr_init_done    (stat_csr_init_done)
  );

endmodule
