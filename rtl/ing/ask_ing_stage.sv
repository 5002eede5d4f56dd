// Row staging of one ingress port, three rows deep.
module ask_ing_stage
  import ask_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    ing_stage_push_valid,
    input  logic                    ing_stage_push_pending,  // cell not known yet
    input  logic                    ing_stage_push_seq,
    input  row_write_t              ing_stage_push_row,
    input  logic                    ing_stage_patch_valid,
    input  logic       [CELL_W-1:0] ing_stage_patch_cell,
    input  logic                    ing_stage_drop_pending,
    output logic                    stage_ing_full,
    output logic       [       1:0] stage_ing_seq_busy,      // rows to write, by frame sequence bit
    output logic                    ing_buf_row_valid,
    input  logic                    buf_ing_row_ready,
    output row_write_t              ing_buf_row
);

  localparam int unsigned DEPTH = 3;

  // Pointers are one-hot because the depth is not a power of two.
  function automatic logic [DEPTH-1:0] next_ptr(input logic [DEPTH-1:0] ptr);
    return {ptr[DEPTH-2:0], ptr[DEPTH-1]};
  endfunction

  function automatic logic [DEPTH-1:0] prev_ptr(input logic [DEPTH-1:0] ptr);
    return {ptr[0], ptr[DEPTH-1:1]};
  endfunction

  // ENTRIES
  logic       [DEPTH-1:0] entry_valid_q;
  logic       [DEPTH-1:0] entry_pending_q;
  logic       [DEPTH-1:0] entry_seq_q;
  row_write_t             entry_row_q     [DEPTH];
  logic       [DEPTH-1:0] head_q;
  logic       [DEPTH-1:0] tail_q;
  logic       [DEPTH-1:0] drop_ptr;
  logic                   pop;
  logic                   drop;

  assign drop_ptr = prev_ptr(tail_q);
  assign drop = ing_stage_drop_pending && |(drop_ptr & entry_valid_q & entry_pending_q);
  assign ing_buf_row_valid = |(head_q & entry_valid_q & ~entry_pending_q);
  assign pop = ing_buf_row_valid && buf_ing_row_ready;
  assign stage_ing_full = |(tail_q & entry_valid_q);

  always_comb begin
    ing_buf_row = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (head_q[i]) begin
        ing_buf_row = entry_row_q[i];
      end
    end
  end

  always_comb begin
    stage_ing_seq_busy = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_valid_q[i] && !entry_pending_q[i]) begin
        stage_ing_seq_busy[entry_seq_q[i]] = 1'b1;
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= DEPTH'(1);
      tail_q <= DEPTH'(1);
    end else begin
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      if (ing_stage_push_valid) begin
        tail_q <= next_ptr(tail_q);
      end else if (drop) begin
        tail_q <= drop_ptr;
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      entry_pending_q <= '0;
      entry_seq_q     <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (ing_stage_push_valid && tail_q[i]) begin
          entry_valid_q[i]   <= 1'b1;
          entry_pending_q[i] <= ing_stage_push_pending;
          entry_seq_q[i]     <= ing_stage_push_seq;
        end else if (pop && head_q[i]) begin
          entry_valid_q[i] <= 1'b0;
        end else if (drop && drop_ptr[i]) begin
          entry_valid_q[i]   <= 1'b0;
          entry_pending_q[i] <= 1'b0;
        end else if (ing_stage_patch_valid && entry_pending_q[i]) begin
          entry_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // ROW DATA
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (ing_stage_push_valid && tail_q[i]) begin
        entry_row_q[i] <= ing_stage_push_row;
      end else if (ing_stage_patch_valid && entry_pending_q[i]) begin
        entry_row_q[i].cell_index <= ing_stage_patch_cell;
      end
    end
  end

endmodule
