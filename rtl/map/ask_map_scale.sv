// Congestion scale per group: scaling rows and the pass-start sample.
module ask_map_scale
  import ask_pkg::*;
#(
    localparam int unsigned SCALE_W = GRANT_WORDS_W + 1  // 0 to 65,536
) (
    input logic clk,
    input logic rst_n,

    // TIMEBASE AND DEPTHS
    input logic                               timer_scale_frame_start,
    input logic                               csr_scale_pass_start,
    input logic [NUM_GROUPS-1:0][BYTES_W-1:0] qm_scale_group_yellow,

    // GROUP SCALING TABLE
    input logic map_scale_cfg_valid,  // group scaling request on the bus
    input logic map_scale_cfg_write,
    input logic [CFG_INDEX_W-1:0] map_scale_cfg_index,
    input group_scale_cmd_t map_scale_cfg_command,
    output logic scale_map_cfg_ack,
    output logic scale_map_cfg_error,
    output logic [CFG_DATA_W-1:0] scale_map_cfg_rdata,

    // SCALE FOR THE CURRENT PASS
    output logic [NUM_GROUPS-1:0][SCALE_W-1:0] scale_map_scale
);

  localparam int unsigned GROUP_SCALE_W = $bits(group_scale_row_t);
  localparam int unsigned MULTIPLIERS = NUM_GROUPS / 2;
  localparam int unsigned PRODUCT_W = BYTES_W + RECIPROCAL_W;
  localparam logic [SCALE_W-1:0] SCALE_FULL = SCALE_W'(1) << (SCALE_W - 1);

  typedef enum logic [1:0] {
    KIND_FULL,
    KIND_ZERO,
    KIND_SPAN
  } scale_kind_e;

  // ROWS AND RECIPROCALS
  group_scale_row_t [NUM_GROUPS-1:0] row_q;
  logic [NUM_GROUPS-1:0][RECIPROCAL_W-1:0] reciprocal_q;

  // COMMAND
  // Every command is answered in the cycle after it is taken. The reciprocal comes with the
  // write, computed when the row was staged.
  logic ack_q;
  logic ack_gap_q;
  logic error_q;
  logic [GROUP_SCALE_W-1:0] rdata_q;
  logic commit_pending_q;
  logic [GROUP_W-1:0] command_group_q;
  group_scale_row_t command_row_q;
  logic [RECIPROCAL_W-1:0] command_reciprocal_q;
  logic round_first_q;  // first multiply round, the cycle after the sample
  logic round_second_q;

  logic [GROUP_W-1:0] cfg_group;
  logic cfg_in_range;
  logic cfg_take;
  group_scale_row_t cfg_row;
  logic cfg_refused;  // upper threshold set but not above the lower one
  logic cfg_store;

  assign cfg_group = map_scale_cfg_index[GROUP_W-1:0];
  assign cfg_in_range = 32'(map_scale_cfg_index) < NUM_GROUPS;
  assign cfg_row = map_scale_cfg_command.row;
  assign cfg_refused = (cfg_row.upper != '0) && (cfg_row.upper <= cfg_row.lower);

  // The register block keeps the request up for the ack cycle and the one after.
  assign cfg_take = map_scale_cfg_valid && !ack_q && !ack_gap_q && !commit_pending_q;
  assign cfg_store = cfg_take && cfg_in_range && map_scale_cfg_write && !cfg_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      ack_gap_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      command_group_q <= '0;
      command_row_q <= '0;
      command_reciprocal_q <= '0;
    end else begin
      ack_q <= cfg_take;
      ack_gap_q <= ack_q;
      error_q <= cfg_take && (!cfg_in_range || (map_scale_cfg_write && cfg_refused));
      rdata_q <= '0;
      if (cfg_take) begin
        rdata_q <= (cfg_in_range && !map_scale_cfg_write) ? row_q[cfg_group] : '0;
      end
      if (cfg_store) begin
        command_group_q <= cfg_group;
        command_row_q <= cfg_row;
        command_reciprocal_q <= (cfg_row.upper != '0) ? map_scale_cfg_command.reciprocal : '0;
      end
    end
  end

  // COMMIT
  // A row acknowledged in the sample cycle or the cycle after waits until both reciprocals of
  // its multiplier are taken, so that one pass never mixes an old row with a new one.
  logic commit_now;

  assign commit_now = commit_pending_q && !csr_scale_pass_start && !round_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
      row_q <= '0;
      reciprocal_q <= '0;
    end else begin
      if (commit_now) begin
        commit_pending_q <= 1'b0;
        row_q[command_group_q] <= command_row_q;
        reciprocal_q[command_group_q] <= command_reciprocal_q;
      end else if (cfg_store) begin
        commit_pending_q <= 1'b1;
      end
    end
  end

  assign scale_map_cfg_ack   = ack_q;
  assign scale_map_cfg_error = error_q;
  assign scale_map_cfg_rdata = CFG_DATA_W'(rdata_q);

  // DEPTHS AT FRAME START
  // Depths are taken in the frame's first cycle even when an apply delays the pass, and the
  // pass compares them with the rows the apply left.
  logic [NUM_GROUPS-1:0][BYTES_W-1:0] yellow_q;
  logic [NUM_GROUPS-1:0][BYTES_W-1:0] pass_yellow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yellow_q <= '0;
    end else if (timer_scale_frame_start) begin
      yellow_q <= qm_scale_group_yellow;
    end
  end

  assign pass_yellow = timer_scale_frame_start ? qm_scale_group_yellow : yellow_q;

  // PASS-START SAMPLE
  // Each multiplier has operand registers of its own. The sample loads them with its first
  // group and holds the second group aside, which the next cycle moves in.
  typedef struct packed {
    logic [BYTES_W-1:0] headroom;  // upper threshold less the depth
    scale_kind_e kind;
  } sample_t;

  function automatic sample_t sample (input group_scale_row_t row,
                                      input logic [BYTES_W-1:0] yellow);
    sample.headroom = row.upper - yellow;
    if ((row.upper == '0) || (yellow <= row.lower)) begin
      sample.kind = KIND_FULL;
    end else if (yellow >= row.upper) begin
      sample.kind = KIND_ZERO;
    end else begin
      sample.kind = KIND_SPAN;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_first_q  <= 1'b0;
      round_second_q <= 1'b0;
    end else begin
      round_first_q  <= csr_scale_pass_start;
      round_second_q <= round_first_q;
    end
  end

  for (genvar m = 0; m < MULTIPLIERS; m++) begin : g_multiply
    localparam int unsigned LOW = m;
    localparam int unsigned HIGH = m + MULTIPLIERS;

    sample_t operand_q;
    sample_t second_q;
    logic [RECIPROCAL_W-1:0] reciprocal_operand_q;
    logic [PRODUCT_W-1:0] product;
    logic [SCALE_W-1:0] scale;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        operand_q <= '{headroom: '0, kind: KIND_FULL};
        second_q <= '{headroom: '0, kind: KIND_FULL};
        reciprocal_operand_q <= '0;
      end else if (csr_scale_pass_start) begin
        operand_q <= sample (row_q[LOW], pass_yellow[LOW]);
        second_q <= sample (row_q[HIGH], pass_yellow[HIGH]);
        reciprocal_operand_q <= reciprocal_q[LOW];
      end else if (round_first_q) begin
        operand_q <= second_q;
        reciprocal_operand_q <= reciprocal_q[HIGH];
      end
    end

    // The headroom is below the span, so the product stays under 2^32.
    assign product = PRODUCT_W'(operand_q.headroom) * PRODUCT_W'(reciprocal_operand_q);

    always_comb begin
      unique case (operand_q.kind)
        KIND_ZERO: scale = '0;
        KIND_SPAN: scale = SCALE_W'(product[2*GRANT_WORDS_W-1:GRANT_WORDS_W]);
        default:   scale = SCALE_FULL;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scale_map_scale[LOW]  <= SCALE_FULL;
        scale_map_scale[HIGH] <= SCALE_FULL;
      end else if (round_first_q) begin
        scale_map_scale[LOW] <= scale;
      end else if (round_second_q) begin
        scale_map_scale[HIGH] <= scale;
      end
    end

    logic product_unused;
    assign product_unused = ^{product[PRODUCT_W-1:2*GRANT_WORDS_W], product[GRANT_WORDS_W-1:0]};
  end

endmodule
