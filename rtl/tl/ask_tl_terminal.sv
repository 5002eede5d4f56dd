// Terminal rows of one port: fault counts, suppression, drift and the drift event queue.
module ask_tl_terminal
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic             [               7:0] csr_tl_fault_limit,
    input  logic             [               7:0] csr_tl_drift_limit,
    input  logic             [        TERM_W-1:0] due_older_terminal,
    input  logic             [        TERM_W-1:0] due_newer_terminal,
    input  logic                                  outcome_older_valid,
    input  logic             [        TERM_W-1:0] outcome_older_terminal,
    input  outcome_e                              outcome_older,
    input  logic             [DRIFT_OFFSET_W-1:0] outcome_older_offset,
    input  logic             [ DRIFT_FRAME_W-1:0] outcome_older_frame,
    input  logic                                  outcome_newer_valid,
    input  logic             [        TERM_W-1:0] outcome_newer_terminal,
    input  outcome_e                              outcome_newer,
    input  logic             [DRIFT_OFFSET_W-1:0] outcome_newer_offset,
    input  logic             [ DRIFT_FRAME_W-1:0] outcome_newer_frame,
    output logic             [TERMS_PER_PORT-1:0] tl_map_suppressed,
    output logic                                  tl_csr_delim_fault,
    output logic                                  tl_csr_drift,
    input  logic                                  csr_tl_drift_pop,
    output drift_event_t                          tl_csr_drift_event,
    output tl_queue_status_t                      tl_csr_drift_status,
    input  cfg_req_t                              csr_tl_cfg_req,
    output cfg_rsp_t                              tl_csr_cfg_rsp
);

  localparam int unsigned PORT_FIELD_W = CFG_INDEX_W - TERM_W;
  localparam logic [PORT_FIELD_W-1:0] PORT_FIELD = PORT_FIELD_W'(PORT);
  localparam int unsigned QUEUE_PTR_W = $clog2(TL_QUEUE_DEPTH);
  localparam int unsigned ROOM_W = TL_QUEUE_COUNT_W + 1;
  localparam logic [ROOM_W-1:0] QUEUE_DEPTH = ROOM_W'(TL_QUEUE_DEPTH);

  typedef struct packed {
    logic drift;
    logic [DRIFT_OFFSET_W-1:0] offset;  // of the last on-time outcome
    terminal_row_t fault;
  } row_t;

  typedef struct packed {
    logic [TERM_W-1:0] terminal;
    logic [DRIFT_FRAME_W-1:0] frame;
    logic [DRIFT_OFFSET_W-1:0] offset;
  } drift_entry_t;

  row_t [TERMS_PER_PORT-1:0] row_q;

  // CONFIGURATION ACCESS
  // A write clears the row, and an outcome in the same cycle lands on the cleared row.
  logic                      cfg_hit;
  logic                      cfg_clear;
  logic [        TERM_W-1:0] cfg_terminal;
  logic                      ack_q;
  logic [    CFG_DATA_W-1:0] rdata_q;

  assign cfg_hit = csr_tl_cfg_req.valid && (csr_tl_cfg_req.table_id == TBL_TERMINAL) &&
      (csr_tl_cfg_req.index[CFG_INDEX_W-1:TERM_W] == PORT_FIELD) && !ack_q;
  assign cfg_clear = cfg_hit && csr_tl_cfg_req.write;
  assign cfg_terminal = csr_tl_cfg_req.index[TERM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= cfg_hit;
      if (cfg_hit) begin
        rdata_q <= CFG_DATA_W'({
          row_q[cfg_terminal].drift,
          WORD_POS_W'($signed(row_q[cfg_terminal].offset)),
          row_q[cfg_terminal].fault
        });
      end
    end
  end

  assign tl_csr_cfg_rsp.init_done = 1'b1;
  assign tl_csr_cfg_rsp.ack = ack_q;
  assign tl_csr_cfg_rsp.error = 1'b0;
  assign tl_csr_cfg_rsp.rdata = rdata_q;

  // OUTCOME UPDATE
  function automatic logic drifted(input outcome_e outcome, input logic [DRIFT_OFFSET_W-1:0] offset,
                                   input logic [7:0] limit);
    logic [DRIFT_OFFSET_W-1:0] magnitude;
    magnitude = offset[DRIFT_OFFSET_W-1] ? (~offset + 1'b1) : offset;
    return (outcome == OUTCOME_ON_TIME) && (limit != '0) && (magnitude >= DRIFT_OFFSET_W'(limit));
  endfunction

  function automatic row_t apply(input row_t row, input outcome_e outcome,
                                 input logic [DRIFT_OFFSET_W-1:0] offset, input logic drift,
                                 input logic [7:0] limit);
    row_t next;
    next = row;
    next.fault.last_outcome = outcome;
    if (outcome == OUTCOME_ON_TIME) begin
      next.fault.fault_count = '0;
      next.offset = offset;
    end else begin
      if (row.fault.fault_count != 8'hFF) begin
        next.fault.fault_count = row.fault.fault_count + 1'b1;
      end
      if ((limit != '0) && (next.fault.fault_count >= limit)) begin
        next.fault.suppressed = 1'b1;
      end
    end
    if (drift) begin
      next.drift = 1'b1;
    end
    return next;
  endfunction

  logic older_drift;
  logic newer_drift;
  row_t older_read;
  row_t newer_read;
  row_t older_read_q;  // row_q[outcome_older_terminal]
  row_t newer_read_q;  // row_q[outcome_newer_terminal]
  row_t older_base;
  row_t older_row;
  row_t newer_base;
  row_t newer_row;
  logic older_suppresses;
  logic newer_suppresses;
  logic delim_fault_q;
  logic drift_q;

  assign older_drift = outcome_older_valid && drifted(
      outcome_older, outcome_older_offset, csr_tl_drift_limit
  );
  assign newer_drift = outcome_newer_valid && drifted(
      outcome_newer, outcome_newer_offset, csr_tl_drift_limit
  );

  // ROWS READ AHEAD
  // The rows of the next cycle's outcomes are selected a cycle early, with the
  // writes of this cycle forwarded, so the 128-way select stays off the update.
  always_comb begin
    older_read = row_q[due_older_terminal];
    if (cfg_clear && (cfg_terminal == due_older_terminal)) begin
      older_read = '0;
    end
    if (outcome_older_valid && (outcome_older_terminal == due_older_terminal)) begin
      older_read = older_row;
    end
    if (outcome_newer_valid && (outcome_newer_terminal == due_older_terminal)) begin
      older_read = newer_row;
    end

    newer_read = row_q[due_newer_terminal];
    if (cfg_clear && (cfg_terminal == due_newer_terminal)) begin
      newer_read = '0;
    end
    if (outcome_older_valid && (outcome_older_terminal == due_newer_terminal)) begin
      newer_read = older_row;
    end
    if (outcome_newer_valid && (outcome_newer_terminal == due_newer_terminal)) begin
      newer_read = newer_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_read_q <= '0;
      newer_read_q <= '0;
    end else begin
      older_read_q <= older_read;
      newer_read_q <= newer_read;
    end
  end

  // The older frame's outcome goes first when both name one terminal.
  always_comb begin
    older_base = older_read_q;
    if (cfg_clear && (cfg_terminal == outcome_older_terminal)) begin
      older_base = '0;
    end
    older_row =
        apply(older_base, outcome_older, outcome_older_offset, older_drift, csr_tl_fault_limit);

    newer_base = newer_read_q;
    if (cfg_clear && (cfg_terminal == outcome_newer_terminal)) begin
      newer_base = '0;
    end
    if (outcome_older_valid && (outcome_older_terminal == outcome_newer_terminal)) begin
      newer_base = older_row;
    end
    newer_row =
        apply(newer_base, outcome_newer, outcome_newer_offset, newer_drift, csr_tl_fault_limit);
  end

  assign older_suppresses = outcome_older_valid && older_row.fault.suppressed &&
      !older_base.fault.suppressed;
  assign newer_suppresses = outcome_newer_valid && newer_row.fault.suppressed &&
      !newer_base.fault.suppressed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else begin
      for (int t = 0; t < TERMS_PER_PORT; t++) begin
        if (outcome_newer_valid && (outcome_newer_terminal == TERM_W'(t))) begin
          row_q[t] <= newer_row;
        end else if (outcome_older_valid && (outcome_older_terminal == TERM_W'(t))) begin
          row_q[t] <= older_row;
        end else if (cfg_clear && (cfg_terminal == TERM_W'(t))) begin
          row_q[t] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delim_fault_q <= 1'b0;
    end else begin
      delim_fault_q <= older_suppresses || newer_suppresses;
    end
  end

  assign tl_csr_delim_fault = delim_fault_q;

  always_comb begin
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      tl_map_suppressed[t] = row_q[t].fault.suppressed;
    end
  end

  // DRIFT QUEUE
  // Up to two events arrive per cycle, the older frame's first. A pop takes
  // the head as it stood in the read cycle and its room is free for the
  // events of that cycle. Events beyond the room are dropped and counted.
  drift_entry_t                        drift_store_q    [TL_QUEUE_DEPTH];
  logic         [     QUEUE_PTR_W-1:0] drift_read_q;
  logic         [     QUEUE_PTR_W-1:0] drift_write_q;
  logic         [TL_QUEUE_COUNT_W-1:0] drift_count_q;
  logic         [    TL_DROPPED_W-1:0] drift_dropped_q;
  logic                                drift_pop;
  logic         [          ROOM_W-1:0] drift_room;
  logic                                drift_take_older;
  logic                                drift_take_newer;
  logic         [     QUEUE_PTR_W-1:0] drift_newer_slot;
  logic         [                 1:0] drift_taken;
  logic         [                 1:0] drift_lost;
  drift_entry_t                        drift_head;

  assign drift_pop = csr_tl_drift_pop && (drift_count_q != '0);
  assign drift_room = QUEUE_DEPTH - ROOM_W'(drift_count_q) + ROOM_W'(drift_pop);
  assign drift_take_older = older_drift && (drift_room != '0);
  assign drift_take_newer = newer_drift && (drift_room > ROOM_W'(drift_take_older));
  assign drift_newer_slot = drift_write_q + QUEUE_PTR_W'(drift_take_older);
  assign drift_taken = 2'(drift_take_older) + 2'(drift_take_newer);
  assign drift_lost = 2'(older_drift && !drift_take_older) + 2'(newer_drift && !drift_take_newer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_read_q <= '0;
      drift_write_q <= '0;
      drift_count_q <= '0;
      drift_dropped_q <= '0;
      drift_q <= 1'b0;
    end else begin
      drift_read_q <= drift_read_q + QUEUE_PTR_W'(drift_pop);
      drift_write_q <= drift_write_q + QUEUE_PTR_W'(drift_taken);
      drift_count_q <= drift_count_q + TL_QUEUE_COUNT_W'(drift_taken) -
          TL_QUEUE_COUNT_W'(drift_pop);
      drift_dropped_q <= drift_dropped_q + TL_DROPPED_W'(drift_lost);
      drift_q <= older_drift || newer_drift;
    end
  end

  always_ff @(posedge clk) begin
    if (drift_take_older) begin
      drift_store_q[drift_write_q] <= '{
          terminal: outcome_older_terminal,
          frame: outcome_older_frame,
          offset: outcome_older_offset
      };
    end
    if (drift_take_newer) begin
      drift_store_q[drift_newer_slot] <= '{
          terminal: outcome_newer_terminal,
          frame: outcome_newer_frame,
          offset: outcome_newer_offset
      };
    end
  end

  assign drift_head   = drift_store_q[drift_read_q];
  assign tl_csr_drift = drift_q;

  always_comb begin
    tl_csr_drift_event = '0;
    if (drift_count_q != '0) begin
      tl_csr_drift_event.valid = 1'b1;
      tl_csr_drift_event.terminal = drift_head.terminal;
      tl_csr_drift_event.frame = drift_head.frame;
      tl_csr_drift_event.offset = WORD_POS_W'($signed(drift_head.offset));
    end
  end

  assign tl_csr_drift_status = '{dropped: drift_dropped_q, entries: drift_count_q};

  logic unused_cfg;
  assign unused_cfg = ^{csr_tl_cfg_req.data};

endmodule
