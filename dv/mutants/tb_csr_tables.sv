// Table command acceptance of the register block for every table number, access and index edge.
module tb_csr_tables
  import ask_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output logic failed
);

  localparam logic [15:0] ADDR_STATUS = 16'h0004;
  localparam logic [15:0] ADDR_TBL_INDEX = 16'h0050;
  localparam logic [15:0] ADDR_TBL_CMD = 16'h0054;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned TABLE_NUMBERS = 16;
  localparam int unsigned KNOWN_TABLES = 15;
  localparam int unsigned EDGES = 3;  // index 0, last row, first row past the end
  localparam int unsigned SETTLE_CYCLES = 12;

  // Rows per table at the default build (four ports, 512 IDs a port, 4,096 policers).
  function automatic int unsigned table_rows(input int unsigned number);
    case (number)
      0: return 128 * 4;
      1: return 4096;
      2: return 4096;
      3: return 256;
      4: return 32;
      5: return 256;
      6: return 512 * 4;
      7: return 32;
      8: return 512 * 4;
      9: return 256;
      10: return 32;
      11: return 128 * 4;
      12: return 4096;
      13: return 128 * 4;
      14: return 128 * 4;
      default: return 0;
    endcase
  endfunction

  // Unit that holds each table.
  function automatic cfg_owner_e table_owner(input cfg_table_e number);
    case (number)
      TBL_MEMBER: return OWN_ING;
      TBL_VLAN: return OWN_CLS;
      TBL_POL_CFG, TBL_POL_STATE, TBL_AGG_CFG, TBL_AGG_STATE: return OWN_POL;
      TBL_QUEUE_ADM, TBL_GROUP_ADM, TBL_QUEUE_DEPTH, TBL_GROUP_DEPTH: return OWN_QM;
      TBL_QUEUE_SCH: return OWN_SCH;
      TBL_PROFILE, TBL_GROUP_SCALE: return OWN_MAP;
      TBL_DEMAND: return OWN_DEM;
      default: return OWN_TL;
    endcase
  endfunction

  function automatic logic table_read_only(input int unsigned number);
    return (number == 8) || (number == 9) || (number == 10) || (number == 12) || (number == 14);
  endfunction

  // Writes to these tables wait in the staged-write queue for a COMMIT, which never comes here.
  function automatic logic table_staged(input int unsigned number);
    return (number == 2) || (number == 6) || (number == 7) || (number == 11) || (number == 13);
  endfunction

  // DEVICE UNDER TEST
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;
  cfg_req_t cfg_req;
  cfg_rsp_t [NUM_OWNERS-1:0] cfg_rsp;
  cfg_regs_t regs;

  ask_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (awaddr),
      .s_axil_awprot         (3'd0),
      .s_axil_awvalid        (awvalid),
      .s_axil_awready        (awready),
      .s_axil_wdata          (wdata),
      .s_axil_wstrb          (4'hF),
      .s_axil_wvalid         (wvalid),
      .s_axil_wready         (wready),
      .s_axil_bresp          (bresp),
      .s_axil_bvalid         (bvalid),
      .s_axil_bready         (bready),
      .s_axil_araddr         (araddr),
      .s_axil_arprot         (3'd0),
      .s_axil_arvalid        (arvalid),
      .s_axil_arready        (arready),
      .s_axil_rdata          (rdata),
      .s_axil_rresp          (rresp),
      .s_axil_rvalid         (rvalid),
      .s_axil_rready         (rready),
      .csr_irq               (irq),
      .csr_all_cfg_req       (cfg_req),
      .unit_csr_cfg_rsp      (cfg_rsp),
      .csr_all_regs          (regs),
      .csr_tl_drift_limit    (),
      .csr_tl_pops           (),
      .tl_csr_queues         ('0),
      .timer_csr_frame_start (1'b0),
      .timer_csr_frame_cycle ('0),
      .timer_csr_frame_number('0),
      .csr_all_pass_start    (),
      .unit_csr_status       ('0),
      .ing_csr_event         ('0),
      .dem_csr_report_ignored('0),
      .buf_csr_free_cells    ('0),
      .dba_csr_pass_cycles   ('0),
      .csr_stat_cmd_valid    (),
      .csr_stat_cmd          (),
      .stat_csr_done         (1'b0),
      .stat_csr_data         ('0),
      .stat_csr_init_done    (1'b1)
  );

  // OWNER STAND-IN
  // The owning unit acknowledges one cycle after a request appears.
  logic owner_ack_q;
  logic request_seen_q;
  logic request_start;
  int unsigned requests_seen_q;
  cfg_req_t request_first_q;

  assign request_start = cfg_req.valid && !request_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_ack_q <= 1'b0;
      request_seen_q <= 1'b0;
    end else begin
      owner_ack_q <= cfg_req.valid && !owner_ack_q;
      request_seen_q <= cfg_req.valid;
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_OWNERS; o++) begin
      cfg_rsp[o].init_done = 1'b1;
      cfg_rsp[o].ack = owner_ack_q && (table_owner(cfg_req.table_id) == cfg_owner_e'(o));
      cfg_rsp[o].error = 1'b0;
      cfg_rsp[o].rdata = '0;
    end
  end

  // SEQUENCE
  typedef enum logic [3:0] {
    ST_INDEX,
    ST_INDEX_RESP,
    ST_COMMAND,
    ST_COMMAND_RESP,
    ST_SETTLE,
    ST_STATUS,
    ST_STATUS_DATA,
    ST_NEXT,
    ST_FINISH,
    ST_IDLE
  } step_e;

  step_e step_q;
  int unsigned table_q;
  int unsigned write_q;
  int unsigned edge_q;
  int unsigned wait_q;
  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle_q;
  logic aw_done_q;
  logic w_done_q;

  logic [15:0] case_index;
  logic case_ok;
  logic case_request;

  always_comb begin
    case (edge_q)
      0: case_index = 16'd0;
      1: case_index = 16'(table_rows(table_q) - 1);
      default: case_index = 16'(table_rows(table_q));
    endcase
    case_ok = (table_q < KNOWN_TABLES) && (32'(case_index) < table_rows(table_q)) &&
        !((write_q != 0) && table_read_only(table_q));
    case_request = case_ok && !((write_q != 0) && table_staged(table_q));
  end

  // Counters are updated at once so that several checks in one cycle all count.
  task automatic check(input logic ok, input string what, input longint unsigned expected,
                       input longint unsigned seen);
    checks = checks + 1;
    if (!ok) begin
      failures = failures + 1;
      $display("FAIL cycle %0d: table %0d %0s index %0d: %s expected %0h seen %0h", cycle_q,
               table_q, (write_q != 0) ? "write" : "read", case_index, what, expected, seen);
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= ST_INDEX;
      table_q <= 0;
      write_q <= 0;
      edge_q  <= 0;
      wait_q  <= 0;
      checks   = 0;
      failures = 0;
      cycle_q <= 0;
      aw_done_q <= 1'b0;
      w_done_q <= 1'b0;
      requests_seen_q <= 0;
      request_first_q <= '0;
      awaddr <= '0;
      awvalid <= 1'b0;
      wdata <= '0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      araddr <= '0;
      arvalid <= 1'b0;
      rready <= 1'b0;
      done <= 1'b0;
      failed <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;

      if (request_start) begin
        requests_seen_q <= requests_seen_q + 1;
        request_first_q <= cfg_req;
      end

      // Write address and data are offered together and each is dropped on its own handshake.
      if (awvalid && awready) begin
        awvalid   <= 1'b0;
        aw_done_q <= 1'b1;
      end
      if (wvalid && wready) begin
        wvalid   <= 1'b0;
        w_done_q <= 1'b1;
      end

      case (step_q)
        ST_INDEX: begin
          awaddr <= ADDR_TBL_INDEX;
          wdata <= 32'(case_index);
          awvalid <= 1'b1;
          wvalid <= 1'b1;
          bready <= 1'b1;
          aw_done_q <= 1'b0;
          w_done_q <= 1'b0;
          step_q <= ST_INDEX_RESP;
        end
        ST_INDEX_RESP: begin
          if (bvalid && bready) begin
            check(bresp == RESP_OKAY, "TBL_INDEX write response", RESP_OKAY, bresp);
            bready <= 1'b0;
            step_q <= ST_COMMAND;
          end
        end
        ST_COMMAND: begin
          awaddr <= ADDR_TBL_CMD;
          wdata <= (32'(write_q) << 8) | 32'(table_q);
          awvalid <= 1'b1;
          wvalid <= 1'b1;
          bready <= 1'b1;
          aw_done_q <= 1'b0;
          w_done_q <= 1'b0;
          requests_seen_q <= 0;
          step_q <= ST_COMMAND_RESP;
        end
        ST_COMMAND_RESP: begin
          if (bvalid && bready) begin
            check(bresp == (case_ok ? RESP_OKAY : RESP_SLVERR), "TBL_CMD write response",
                  case_ok ? RESP_OKAY : RESP_SLVERR, bresp);
            bready <= 1'b0;
            wait_q <= 0;
            step_q <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          wait_q <= wait_q + 1;
          if (wait_q == SETTLE_CYCLES) begin
            check(requests_seen_q == (case_request ? 1 : 0), "table requests", case_request ? 1 : 0,
                  requests_seen_q);
            if (case_request && (requests_seen_q != 0)) begin
              check(request_first_q.table_id == cfg_table_e'(table_q), "request table", table_q,
                    request_first_q.table_id);
              check(request_first_q.index == case_index, "request index", case_index,
                    request_first_q.index);
              check(request_first_q.write == (write_q != 0), "request write", write_q,
                    request_first_q.write);
            end
            step_q <= ST_STATUS;
          end
        end
        ST_STATUS: begin
          araddr  <= ADDR_STATUS;
          arvalid <= 1'b1;
          rready  <= 1'b1;
          step_q  <= ST_STATUS_DATA;
        end
        ST_STATUS_DATA: begin
          if (arvalid && arready) begin
            arvalid <= 1'b0;
          end
          if (rvalid && rready) begin
            rready <= 1'b0;
            check(rresp == RESP_OKAY, "STATUS read response", RESP_OKAY, rresp);
            check(rdata[1] == 1'b0, "STATUS.table_busy", 0, rdata[1]);
            check(rdata[2] == 1'b0, "STATUS.table_error", 0, rdata[2]);
            step_q <= ST_NEXT;
          end
        end
        ST_NEXT: begin
          step_q <= ST_INDEX;
          if ((edge_q + 1 < EDGES) && (table_q < KNOWN_TABLES)) begin
            edge_q <= edge_q + 1;
          end else if (write_q == 0) begin
            edge_q  <= 0;
            write_q <= 1;
          end else if (table_q + 1 < TABLE_NUMBERS) begin
            edge_q  <= 0;
            write_q <= 0;
            table_q <= table_q + 1;
          end else begin
            step_q <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          $display("unit-csr-table-commands: %0d checks, %0d failures", checks, failures);
          failed <= (failures != 0) || (checks == 0);
          done   <= 1'b1;
          step_q <= ST_IDLE;
        end
        default: begin
        end
      endcase
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{irq, regs, aw_done_q, w_done_q};

endmodule
