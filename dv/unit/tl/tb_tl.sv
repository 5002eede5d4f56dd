// Frame timer and one burst timeline with flat ports for the C++ harness.
module tb_tl
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic [ FRAME_CYCLE_W-1:0] frame_cycle,
    output logic [    FRAME_NO_W-1:0] frame_number,
    input  logic                      regs_rate_low,
    input  logic [    OVERHEAD_W-1:0] regs_tolerance,
    input  logic [    OVERHEAD_W-1:0] regs_strobe_offset,
    input  logic [ FRAME_CYCLE_W-1:0] regs_deadline,
    input  logic [               7:0] regs_fault_limit,
    input  logic [    WORD_POS_W-1:0] regs_report_lag,
    input  logic [ FRAME_CYCLE_W-1:0] regs_handover_cycle,
    input  logic                      write_valid,
    input  logic [        PORT_W-1:0] write_port,
    input  logic                      write_fallback,
    input  logic [    MAP_SLOT_W-1:0] write_slot,
    input  logic                      write_burst_first,
    input  logic [        TERM_W-1:0] write_terminal,
    input  logic [       ALLOC_W-1:0] write_alloc,
    input  logic [    WORD_POS_W-1:0] write_start,
    input  logic [ GRANT_WORDS_W-1:0] write_size,
    input  logic                      write_report_req,
    input  logic                      done_valid,
    input  logic [        PORT_W-1:0] done_port,
    input  logic                      done_fallback,
    input  logic [      MAP_SLOT_W:0] done_count,
    input  logic                      done_rate_low,
    input  logic [    WORD_POS_W-1:0] done_quiet_length,
    input  logic [    OVERHEAD_W+1:0] done_overhead,
    input  logic [    OVERHEAD_W-1:0] done_delimiter_words,
    output logic                      grant_valid,
    input  logic                      grant_ready,
    output logic [       ALLOC_W-1:0] grant_alloc,
    output logic [    WORD_POS_W-1:0] grant_start,
    output logic [ GRANT_WORDS_W-1:0] grant_size,
    output logic                      grant_report_req,
    output logic                      grant_quiet,
    output logic                      grant_last,
    output logic                      grant_fallback,
    output logic                      burst_reset,
    output logic                      burst_window,
    output logic [        TERM_W-1:0] burst_terminal,
    output logic                      rate_low,
    input  logic                      delim_valid,
    input  logic [   FRAME_TAG_W-1:0] delim_frame_tag,
    input  logic [    WORD_POS_W-1:0] delim_word,
    output logic                      charge_valid,
    output logic [       ALLOC_W-1:0] charge_alloc,
    output logic [   FRAME_TAG_W-1:0] charge_frame_tag,
    output logic                      charge_report_req,
    output logic [ GRANT_WORDS_W-1:0] charge_words,
    output logic [TERMS_PER_PORT-1:0] suppressed,
    output logic                      pass_late,
    output logic                      delim_fault,
    output logic                      ranging,
    output logic                      drift,
    output logic                      handover_cut,
    input  logic [               7:0] regs_drift_limit,
    input  logic                      drift_pop,
    input  logic                      ranging_pop,
    output logic [              31:0] drift_event,
    output logic [              31:0] drift_status,
    output logic [              31:0] ranging_event,
    output logic [              31:0] ranging_status,
    input  logic                      cfg_valid,
    input  logic                      cfg_write,
    input  logic [               3:0] cfg_table,
    input  logic [   CFG_INDEX_W-1:0] cfg_index,
    output logic                      cfg_ack,
    output logic                      cfg_error,
    output logic                      cfg_init_done,
    output logic [              31:0] cfg_rdata
);

  logic [NOW_W-1:0] now;
  logic frame_start;
  port_regs_t regs;
  map_write_t write;
  map_done_t done;
  delim_event_t delim;
  charge_event_t charge;
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;
  tl_pops_t pops;
  tl_queues_t queues;

  ask_tl_timer u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_all_now         (now),
      .timer_all_frame_start (frame_start),
      .timer_all_frame_cycle (frame_cycle),
      .timer_all_frame_number(frame_number)
  );

  always_comb begin
    regs = '0;
    regs.enable = 1'b1;
    regs.rate_low = regs_rate_low;
    regs.window_tolerance = regs_tolerance;
    regs.strobe_offset = regs_strobe_offset;
    regs.deadline = regs_deadline;
    regs.fault_limit = regs_fault_limit;
    regs.report_lag = regs_report_lag;
    write.port = write_port;
    write.kind = write_fallback ? MAP_FALLBACK : MAP_FULL;
    write.slot = write_slot;
    write.rec.burst_first = write_burst_first;
    write.rec.terminal = write_terminal;
    write.rec.alloc = write_alloc;
    write.rec.start = write_start;
    write.rec.size = write_size;
    write.rec.report_req = write_report_req;
    done.port = done_port;
    done.kind = done_fallback ? MAP_FALLBACK : MAP_FULL;
    done.count = done_count;
    done.rate_low = done_rate_low;
    done.quiet_length = done_quiet_length;
    done.overhead = done_overhead;
    done.delimiter_words = done_delimiter_words;
    delim.frame_tag = delim_frame_tag;
    delim.word = delim_word;
    cfg_req = '0;
    cfg_req.valid = cfg_valid;
    cfg_req.write = cfg_write;
    cfg_req.table_id = cfg_table_e'(cfg_table);
    cfg_req.index = cfg_index;
    cfg_req.data = {CFG_DATA_W{1'b1}};
  end

  ask_tl #(
      .PORT           (PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_tl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timer_tl_frame_start      (frame_start),
      .timer_tl_frame_cycle      (frame_cycle),
      .timer_tl_frame_number     (frame_number),
      .csr_tl_regs               (regs),
      .csr_tl_handover_cycle     (regs_handover_cycle),
      .dba_tl_write_valid        (write_valid),
      .dba_tl_write              (write),
      .dba_tl_done_valid         (done_valid),
      .dba_tl_done               (done),
      .tl_framer_grant_valid     (grant_valid),
      .tl_framer_grant_ready     (grant_ready),
      .tl_framer_grant_alloc     (grant_alloc),
      .tl_framer_grant_start     (grant_start),
      .tl_framer_grant_size      (grant_size),
      .tl_framer_grant_report_req(grant_report_req),
      .tl_framer_grant_quiet     (grant_quiet),
      .tl_framer_grant_last      (grant_last),
      .tl_framer_grant_fallback  (grant_fallback),
      .tl_framer_burst_reset     (burst_reset),
      .tl_framer_burst_window    (burst_window),
      .tl_framer_burst_terminal  (burst_terminal),
      .tl_framer_rate_low        (rate_low),
      .ing_tl_delim_valid        (delim_valid),
      .ing_tl_delim              (delim),
      .tl_dem_charge_valid       (charge_valid),
      .tl_dem_charge             (charge),
      .tl_map_suppressed         (suppressed),
      .tl_csr_pass_late          (pass_late),
      .tl_csr_delim_fault        (delim_fault),
      .tl_csr_ranging            (ranging),
      .tl_csr_drift              (drift),
      .tl_csr_handover_cut       (handover_cut),
      .csr_tl_drift_limit        (regs_drift_limit),
      .csr_tl_pops               (pops),
      .tl_csr_queues             (queues),
      .csr_tl_cfg_req            (cfg_req),
      .tl_csr_cfg_rsp            (cfg_rsp)
  );

  assign pops = '{drift: drift_pop, ranging: ranging_pop};
  assign drift_event = queues.drift;
  assign drift_status = {queues.drift_status.dropped, 11'd0, queues.drift_status.entries};
  assign ranging_event = queues.ranging;
  assign ranging_status = {queues.ranging_status.dropped, 11'd0, queues.ranging_status.entries};
  assign charge_alloc = charge.alloc;
  assign charge_frame_tag = charge.frame_tag;
  assign charge_report_req = charge.report_req;
  assign charge_words = charge.words;
  assign cfg_ack = cfg_rsp.ack;
  assign cfg_error = cfg_rsp.error;
  assign cfg_init_done = cfg_rsp.init_done;
  assign cfg_rdata = cfg_rsp.rdata[31:0];

endmodule
