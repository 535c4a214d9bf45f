`include "eb_assert.svh"

module eb_capture_rsp
  import eb_pkg::*;
#(
    parameter bit          Checker   = 1'b0,
    parameter int unsigned RdEntries = 8,
    parameter int unsigned WrEntries = 8,
    parameter int unsigned BeatW     = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic halt_i,
    input logic gen_i,
    input logic clear_i,

    // reads and writes waiting for a response, in acceptance order
    input  logic                  rd_alloc_i,
    input  core_id_t              rd_alloc_id_i,
    input  rsp_dest_e             rd_alloc_dest_i,
    input  seq_t                  rd_alloc_seq_i,
    input  logic                  rd_alloc_by_write_i,
    input  logic      [BeatW-1:0] rd_alloc_beats_i,
    input  axi_resp_e             rd_alloc_resp_i,
    output logic                  rd_room_o,
    output logic                  rd_room2_o,
    input  logic                  wr_alloc_i,
    input  core_id_t              wr_alloc_id_i,
    input  rsp_dest_e             wr_alloc_dest_i,
    input  seq_t                  wr_alloc_seq_i,
    input  axi_resp_e             wr_alloc_resp_i,
    output logic                  wr_room_o,
    output logic                  wr_room2_o,
    output logic                  wr_room3_o,
    output logic                  idle_o,

    // core response channels
    output logic    r_valid_o,
    output core_r_t r_o,
    input  logic    r_ready_i,
    output logic    b_valid_o,
    output core_b_t b_o,
    input  logic    b_ready_i,

    // main responses copied for the checker
    output logic    repl_r_valid_o,
    output repl_r_t repl_r_o,
    output logic    repl_b_valid_o,
    output repl_b_t repl_b_o,

    // checker responses from compare
    input  logic    chk_r_valid_i,
    input  core_r_t chk_r_i,
    output logic    chk_r_ready_o,
    input  logic    chk_b_valid_i,
    input  core_b_t chk_b_i,
    output logic    chk_b_ready_o,

    // main read data
    input  logic    fwd_rsp_valid_i,
    input  rd_rsp_t fwd_rsp_i,
    output logic    fwd_rsp_ready_o,

    // main device and atomic responses
    input  logic    io_rsp_valid_i,
    input  io_rsp_t io_rsp_i,
    output logic    io_rsp_ready_o
);

  // one search port per source
  localparam int unsigned RdPorts = 4;
  localparam int unsigned WrPorts = 3;
  localparam int unsigned RdPortW = $clog2(RdPorts);
  localparam int unsigned WrPortW = $clog2(WrPorts);
  localparam int unsigned RdPortFwd = 0;
  localparam int unsigned RdPortIo = 1;
  localparam int unsigned RdPortChk = 2;
  localparam int unsigned RdPortLocal = 3;
  localparam int unsigned WrPortIo = 0;
  localparam int unsigned WrPortChk = 1;
  localparam int unsigned WrPortLocal = 2;

  logic                         rd_empty;
  logic      [RdPorts-1:0]      rd_any;
  logic      [RdPorts-1:0][1:0] rd_dest;
  logic      [RdPorts-1:0]      rd_use_id;
  core_id_t  [RdPorts-1:0]      rd_id;
  logic      [RdPorts-1:0]      rd_found;
  logic      [RdPorts-1:0]      rd_exists;
  core_id_t  [RdPorts-1:0]      rd_found_id;
  core_id_t                     rd_sel_id;
  seq_t                         rd_sel_seq;
  logic                         rd_sel_by_write;
  logic                         rd_sel_last;
  axi_resp_e                    rd_sel_resp;
  logic                         rd_consume;
  logic      [RdPortW-1:0]      rd_port;

  logic                         wr_empty;
  logic      [WrPorts-1:0]      wr_any;
  logic      [WrPorts-1:0][1:0] wr_dest;
  logic      [WrPorts-1:0]      wr_use_id;
  core_id_t  [WrPorts-1:0]      wr_id;
  logic      [WrPorts-1:0]      wr_found;
  logic      [WrPorts-1:0]      wr_exists;
  core_id_t                     wr_sel_id;
  seq_t                         wr_sel_seq;
  axi_resp_e                    wr_sel_resp;
  logic                         wr_consume;
  logic      [WrPortW-1:0]      wr_port;

  // verilator lint_off PINCONNECTEMPTY
  // reads never ask for three entries
  eb_capture_track #(
      .Entries(RdEntries),
      .BeatW  (BeatW),
      .Ports  (RdPorts)
  ) u_rd_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (clear_i),
      .alloc_i         (rd_alloc_i),
      .alloc_id_i      (rd_alloc_id_i),
      .alloc_dest_i    (rd_alloc_dest_i),
      .alloc_seq_i     (rd_alloc_seq_i),
      .alloc_by_write_i(rd_alloc_by_write_i),
      .alloc_beats_i   (rd_alloc_beats_i),
      .alloc_resp_i    (rd_alloc_resp_i),
      .room_o          (rd_room_o),
      .room2_o         (rd_room2_o),
      .room3_o         (),
      .empty_o         (rd_empty),
      .match_any_i     (rd_any),
      .match_dest_i    (rd_dest),
      .match_use_id_i  (rd_use_id),
      .match_id_i      (rd_id),
      .found_o         (rd_found),
      .exists_o        (rd_exists),
      .found_id_o      (rd_found_id),
      .consume_port_i  (rd_port),
      .consume_i       (rd_consume),
      .sel_id_o        (rd_sel_id),
      .sel_seq_o       (rd_sel_seq),
      .sel_by_write_o  (rd_sel_by_write),
      .sel_last_o      (rd_sel_last),
      .sel_resp_o      (rd_sel_resp)
  );
  // verilator lint_on PINCONNECTEMPTY

  // verilator lint_off PINCONNECTEMPTY
  // a write entry carries one beat
  eb_capture_track #(
      .Entries(WrEntries),
      .BeatW  (1),
      .Ports  (WrPorts)
  ) u_wr_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (clear_i),
      .alloc_i         (wr_alloc_i),
      .alloc_id_i      (wr_alloc_id_i),
      .alloc_dest_i    (wr_alloc_dest_i),
      .alloc_seq_i     (wr_alloc_seq_i),
      .alloc_by_write_i(1'b1),
      .alloc_beats_i   (1'b1),
      .alloc_resp_i    (wr_alloc_resp_i),
      .room_o          (wr_room_o),
      .room2_o         (wr_room2_o),
      .room3_o         (wr_room3_o),
      .empty_o         (wr_empty),
      .match_any_i     (wr_any),
      .match_dest_i    (wr_dest),
      .match_use_id_i  (wr_use_id),
      .match_id_i      (wr_id),
      .found_o         (wr_found),
      .exists_o        (wr_exists),
      .found_id_o      (),
      .consume_port_i  (wr_port),
      .consume_i       (wr_consume),
      .sel_id_o        (wr_sel_id),
      .sel_seq_o       (wr_sel_seq),
      .sel_by_write_o  (),
      .sel_last_o      (),
      .sel_resp_o      (wr_sel_resp)
  );
  // verilator lint_on PINCONNECTEMPTY

  // r channel, one source a cycle
  typedef enum logic [2:0] {
    RSrcNone,
    RSrcHalt,
    RSrcFwd,
    RSrcIo,
    RSrcChk,
    RSrcLocal
  } r_src_e;

  // i/o responses wait in a short queue, so the ready towards the i/o unit comes from its count
  // and not from the search of the tracking table
  logic    io_rsp_valid;
  io_rsp_t io_rsp;
  logic    io_rsp_pop;
  logic    io_queue_full;

  assign io_rsp_ready_o = rst_ni && !io_queue_full;

  // verilator lint_off PINCONNECTEMPTY
  // the ready towards the i/o unit is an internal one
  eb_capture_queue #(
      .Width($bits(io_rsp_t))
  ) u_io_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_i || halt_i),
      .push_i      (io_rsp_valid_i && io_rsp_ready_o),
      .push_data_i (io_rsp_i),
      .full_o      (io_queue_full),
      .full_next_o (),
      .head_valid_o(io_rsp_valid),
      .head_o      (io_rsp),
      .pop_i       (io_rsp_pop && io_rsp_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  logic    r_valid_q;
  core_r_t r_q;
  seq_t    r_seq_q;
  logic    r_by_write_q;
  logic    r_repl_q;
  logic    r_free;
  logic    fwd_stale;
  logic    io_r;
  logic    io_b;
  r_src_e  r_src;
  logic    r_load;

  assign r_free = !r_valid_q || r_ready_i;
  assign fwd_stale = fwd_rsp_valid_i && (fwd_rsp_i.gen != gen_i);
  assign io_r = io_rsp_valid && !io_rsp.is_b;
  assign io_b = io_rsp_valid && io_rsp.is_b;

  // search criteria per source, the local port answers everything during a halt
  always_comb begin
    rd_any               = '0;
    rd_dest              = '0;
    rd_use_id            = '0;
    rd_id                = '0;
    rd_dest[RdPortFwd]   = DestFwd;
    rd_dest[RdPortIo]    = DestIo;
    rd_use_id[RdPortIo]  = 1'b1;
    rd_id[RdPortIo]      = io_rsp.id;
    rd_dest[RdPortChk]   = DestCmp;
    rd_use_id[RdPortChk] = 1'b1;
    rd_id[RdPortChk]     = chk_r_i.id;
    rd_dest[RdPortLocal] = DestLocal;
    rd_any[RdPortLocal]  = halt_i;
  end

  always_comb begin
    r_src   = RSrcNone;
    rd_port = RdPortW'(RdPortLocal);
    if (halt_i) begin
      if (rd_found[RdPortLocal]) begin
        r_src = RSrcHalt;
      end
    end else if (!Checker && fwd_rsp_valid_i && !fwd_stale && rd_found[RdPortFwd]) begin
      r_src   = RSrcFwd;
      rd_port = RdPortW'(RdPortFwd);
    end else if (!Checker && io_r && rd_found[RdPortIo]) begin
      r_src   = RSrcIo;
      rd_port = RdPortW'(RdPortIo);
    end else if (Checker && chk_r_valid_i && rd_found[RdPortChk]) begin
      r_src   = RSrcChk;
      rd_port = RdPortW'(RdPortChk);
    end else if (rd_found[RdPortLocal]) begin
      r_src = RSrcLocal;
    end
  end

  assign r_load = r_free && (r_src != RSrcNone);
  assign rd_consume = r_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_repl_q  <= 1'b0;
    end else if (clear_i) begin
      r_valid_q <= 1'b0;
      r_repl_q  <= 1'b0;
    end else if (r_load) begin
      r_valid_q <= 1'b1;
      r_repl_q  <= !Checker && ((r_src == RSrcFwd) || (r_src == RSrcIo));
    end else if (r_ready_i) begin
      r_valid_q <= 1'b0;
      r_repl_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_seq_q      <= '0;
      r_by_write_q <= 1'b0;
      r_q          <= '0;
    end else if (r_load) begin
      r_seq_q <= rd_sel_seq;
      r_by_write_q <= rd_sel_by_write;
      r_q.id <= rd_sel_id;
      case (r_src)
        RSrcFwd: begin
          r_q.data <= fwd_rsp_i.data;
          r_q.resp <= fwd_rsp_i.resp;
        end
        RSrcIo: begin
          r_q.data <= io_rsp.data;
          r_q.resp <= io_rsp.resp;
        end
        RSrcChk: begin
          r_q.data <= chk_r_i.data;
          r_q.resp <= chk_r_i.resp;
        end
        RSrcLocal: begin
          r_q.data <= '0;
          r_q.resp <= rd_sel_resp;
        end
        default: begin
          r_q.data <= '0;
          r_q.resp <= RespOkay;
        end
      endcase
      r_q.last <= rd_sel_last;
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o = r_q;
  assign repl_r_valid_o = r_valid_q && r_repl_q && r_ready_i;
  assign repl_r_o = '{r: r_q, seq: r_seq_q, by_write: r_by_write_q};

  // b channel
  typedef enum logic [2:0] {
    BSrcNone,
    BSrcHalt,
    BSrcIo,
    BSrcChk,
    BSrcLocal
  } b_src_e;

  logic    b_valid_q;
  core_b_t b_q;
  seq_t    b_seq_q;
  logic    b_repl_q;
  logic    b_free;
  b_src_e  b_src;
  logic    b_load;

  assign b_free = !b_valid_q || b_ready_i;

  always_comb begin
    wr_any               = '0;
    wr_dest              = '0;
    wr_use_id            = '0;
    wr_id                = '0;
    wr_dest[WrPortIo]    = DestIo;
    wr_use_id[WrPortIo]  = 1'b1;
    wr_id[WrPortIo]      = io_rsp.id;
    wr_dest[WrPortChk]   = DestCmp;
    wr_use_id[WrPortChk] = 1'b1;
    wr_id[WrPortChk]     = chk_b_i.id;
    wr_dest[WrPortLocal] = DestLocal;
    wr_any[WrPortLocal]  = halt_i;
  end

  always_comb begin
    b_src   = BSrcNone;
    wr_port = WrPortW'(WrPortLocal);
    if (halt_i) begin
      if (wr_found[WrPortLocal]) begin
        b_src = BSrcHalt;
      end
    end else if (!Checker && io_b && wr_found[WrPortIo]) begin
      b_src   = BSrcIo;
      wr_port = WrPortW'(WrPortIo);
    end else if (Checker && chk_b_valid_i && wr_found[WrPortChk]) begin
      b_src   = BSrcChk;
      wr_port = WrPortW'(WrPortChk);
    end else if (wr_found[WrPortLocal]) begin
      b_src = BSrcLocal;
    end
  end

  assign b_load = b_free && (b_src != BSrcNone);
  assign wr_consume = b_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_repl_q  <= 1'b0;
    end else if (clear_i) begin
      b_valid_q <= 1'b0;
      b_repl_q  <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_repl_q  <= !Checker && ((b_src == BSrcIo) ||
                                ((b_src == BSrcLocal) && (wr_sel_resp == RespOkay)));
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
      b_repl_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_q     <= '0;
      b_seq_q <= '0;
    end else if (b_load) begin
      b_q.id  <= wr_sel_id;
      b_seq_q <= wr_sel_seq;
      case (b_src)
        BSrcIo:    b_q.resp <= io_rsp.resp;
        BSrcChk:   b_q.resp <= chk_b_i.resp;
        BSrcLocal: b_q.resp <= wr_sel_resp;
        default:   b_q.resp <= RespOkay;
      endcase
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o = b_q;
  assign repl_b_valid_o = b_valid_q && b_repl_q && b_ready_i;
  assign repl_b_o = '{b: b_q, seq: b_seq_q};

  // response readies, stale and halted responses are dropped
  assign fwd_rsp_ready_o = halt_i || fwd_stale || (r_load && (r_src == RSrcFwd));
  assign chk_r_ready_o = halt_i || (r_load && (r_src == RSrcChk));
  assign chk_b_ready_o = halt_i || (b_load && (b_src == BSrcChk));
  assign io_rsp_pop = halt_i || (r_load && (r_src == RSrcIo)) || (b_load && (b_src == BSrcIo));

  assign idle_o = rd_empty && wr_empty && !r_valid_q && !b_valid_q;

  // verilator lint_off UNUSEDSIGNAL
  // the last flag of a response beat is taken from the tracked length
  logic [RdPorts-1:0] rd_exists_unused;
  logic [WrPorts-1:0] wr_exists_unused;
  core_id_t fwd_id_unused;
  logic [2:0] last_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign rd_exists_unused = rd_exists;
  assign wr_exists_unused = wr_exists;
  assign fwd_id_unused = fwd_rsp_i.id;
  assign last_unused = {chk_r_i.last, fwd_rsp_i.last, io_rsp.last};

  // response handshakes
  `EB_ASSERT(a_r_hold, r_valid_o && !r_ready_i && !clear_i |=> r_valid_o && $stable(r_o))
  `EB_ASSERT(a_b_hold, b_valid_o && !b_ready_i && !clear_i |=> b_valid_o && $stable(b_o))
  `EB_ASSERT(a_clear_owes_nothing, clear_i |=> idle_o)

  // responses only for outstanding requests
  `EB_ASSERT(a_fwd_rsp_owed, fwd_rsp_valid_i && !fwd_stale && !halt_i |-> rd_exists[RdPortFwd])
  `EB_ASSERT(a_io_rsp_owed, io_r && !halt_i |-> rd_exists[RdPortIo])
  `EB_ASSERT(a_io_rsp_current, io_rsp_valid && !halt_i |-> io_rsp.gen == gen_i)
  if (Checker) begin : g_chk_asserts
    `EB_ASSERT(a_chk_r_owed, chk_r_valid_i && !halt_i |-> rd_exists[RdPortChk])
    `EB_ASSERT(a_chk_b_owed, chk_b_valid_i && !halt_i |-> wr_exists[WrPortChk])
  end
  `EB_ASSERT(a_fwd_in_order, (r_src == RSrcFwd) |-> rd_found_id[RdPortFwd] == fwd_rsp_i.id)
  `EB_ASSERT(a_r_owed, r_load |-> !rd_empty)
  `EB_ASSERT(a_b_owed, b_load |-> !wr_empty)

endmodule
