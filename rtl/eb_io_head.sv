`include "eb_assert.svh"

module eb_io_head
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // request from capture, decoded
    input  logic    req_head_i,
    input  io_req_t io_req_i,
    output logic    head_ready_o,
    // acceptance of the same request in the next cycle, from registers; a write of the next
    // cycle also needs the store buffer port for its line
    output logic    head_ready_next_o,
    output logic    head_write_next_o,

    // state of the pair
    input count_t      retired_i,
    input epoch_t      epoch_i,
    input cmp_status_t cmp_i,
    input epoch_view_t view_i,
    input logic        halt_i,
    input logic        discard_i,
    input logic        fenced_i,
    input line_cnt_t   undrained_i,
    input logic        hold_idle_i,

    // responses towards capture
    input  logic    rsp_room_i,
    input  logic    rsp_push_dw_i,
    output logic    rsp_push_o,
    output io_rsp_t rsp_o,

    // device reads
    output logic     ird_valid_o,
    output mrd_req_t ird_o,
    input  logic     ird_ready_i,
    input  logic     ird_rsp_valid_i,
    input  mrd_rsp_t ird_rsp_i,
    output addr_t    ird_rsp_addr_o,

    // private atomics and exclusives: a read through fwd, ordered with the capture's reads
    output logic    amo_rd_valid_o,
    output rd_req_t amo_rd_o,
    input  logic    amo_rd_ready_i,
    input  rd_rsp_t rd_rsp_i,
    input  logic    amo_rsp_take_i,
    output logic    cap_rd_hold_o,

    // private atomics and exclusives: the write into the store buffer
    output logic   amo_wr_valid_o,
    output sb_wr_t amo_wr_o,
    input  logic   amo_wr_ready_i,
    output logic   amo_wr_head_o,

    // shared atomics: line lock, reservation and the close behind the access
    output logic       lock_req_o,
    output line_addr_t lock_line_o,
    output logic       lock_release_o,
    input  logic       lock_held_i,
    output logic       res_set_o,
    output line_addr_t res_line_o,
    output logic       res_clear_o,
    input  logic       res_valid_i,
    input  line_addr_t res_line_i,
    output logic       close_after_o,
    output count_t     after_count_o,

    // log errors
    input  inj_cfg_t inj_i,
    output logic     inj_done_o,
    output err_evt_t log_err_o,
    output logic     fatal_o
);

  typedef enum logic [4:0] {
    HIdle,
    HLook,
    HWait,
    HOut,
    HOutWait,
    HRead,
    HReadWait,
    HCalc,
    HWrite,
    HShWait,
    HShLog,
    HShLogWait,
    HShPre,
    HShLock,
    HShRead,
    HShReadWait,
    HShCalc,
    HShWrite,
    HShClose,
    HRsp
  } head_state_e;

  typedef logic [IoLogIdxW-1:0] log_idx_t;

  // head access: device reads, atomics and exclusives, one at a time
  head_state_e state_q, state_d;
  io_kind_e kind_q;
  core_id_t id_q;
  addr_t addr_q;
  logic [7:0] len_q;
  logic [2:0] size_q;
  axi_burst_e burst_q;
  logic [AtopW-1:0] atop_q;
  data_t operand_q;
  logic gen_q;
  count_t count_q;
  beat_idx_t beat_q;
  log_idx_t idx_q;
  data_t old_q;
  axi_resp_e resp_q;
  logic r_owed_q;
  logic b_owed_q;
  axi_resp_e b_resp_q;
  logic wr_en_q;
  data_t wr_data_q;
  strb_t wr_strb_q;
  logic replay_q;
  logic sc_ok_q;
  logic lock_own_q;
  logic lock_logged_q;
  count_t lock_count_q;
  logic log_put;
  logic sh_write_need;
  data_t put_data;
  axi_resp_e put_resp;
  logic lock_free_now;

  // log
  logic log_hit;
  log_idx_t log_hit_idx;
  logic log_hit_done;
  logic [7:0] log_hit_len;
  logic log_free;
  logic log_alloc;
  log_idx_t log_alloc_idx;
  logic log_rd;
  logic log_rd_valid;
  data_t log_rd_data;
  axi_resp_e log_rd_resp;
  logic log_rd_fatal;
  logic log_busy_unused;

  // the pair's one reservation, kept here for a private line and in the store buffer for a
  // shared one
  logic res_valid_q;
  line_addr_t res_line_q;
  logic res_drop_q;
  logic excl_take;

  // atomic result
  data_t alu_new;
  strb_t alu_strb;
  logic alu_write;
  logic alu_returns;

  eb_io_alu u_alu (
      .atop_i   (atop_q),
      .size_i   (size_q),
      .offset_i (addr_q[BeatOffW-1:0]),
      .old_i    (old_q),
      .operand_i(operand_q),
      .new_o    (alu_new),
      .strb_o   (alu_strb),
      .write_o  (alu_write),
      .returns_o(alu_returns)
  );

  // issue conditions of a device read (I1, I2)
  logic issue_ok;

  // the store buffer counts a commit's lines in the cycle after the commit, so the undrained
  // count is trusted only once no commit is that recent
  logic commit_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seen_q <= 1'b0;
    end else begin
      commit_seen_q <= view_i.commit;
    end
  end

  assign issue_ok = view_i.running && !halt_i && (view_i.commit_count == count_q) &&
                    !view_i.commit && !commit_seen_q && !cmp_i.pend_valid &&
                    (undrained_i == '0) && hold_idle_i && log_free;

  // request acceptance by the head, formed as if a request were presented
  logic head_ready;
  logic head_accept;
  logic head_take;
  logic sc_holds;

  assign sc_holds = res_valid_q && (res_line_q == io_req_i.addr[AddrW-1:LineOffW]) && !io_req_i.shared;

  always_comb begin
    head_ready = 1'b0;
    if (!halt_i) begin
      if (state_q == HIdle) begin
        unique case (io_req_i.kind)
          IoAtomPriv:  head_ready = 1'b0;
          IoExclWrite: head_ready = !sc_holds;
          default:     head_ready = 1'b1;
        endcase
      end else if (state_q == HWrite) begin
        head_ready = !wr_en_q || amo_wr_ready_i;
      end
    end
  end

  assign head_accept = req_head_i && head_ready;

  always_comb begin
    head_ready_next_o = 1'b0;
    head_write_next_o = 1'b0;
    unique case (state_q)
      HIdle: begin
        unique case (io_req_i.kind)
          IoAtomPriv:  head_ready_next_o = 1'b0;
          IoExclWrite: head_ready_next_o = !sc_holds;
          default:     head_ready_next_o = 1'b1;
        endcase
      end
      HCalc: begin
        head_write_next_o = alu_write && (resp_q == RespOkay);
        head_ready_next_o = !head_write_next_o;
      end
      HWrite: begin
        head_write_next_o = wr_en_q;
        head_ready_next_o = !wr_en_q;
      end
      default: ;
    endcase
  end

  assign head_take   = req_head_i && !halt_i && (state_q == HIdle);
  assign excl_take = head_take && ((io_req_i.kind == IoExclRead) || (io_req_i.kind == IoExclWrite));

  // the private write enters the buffer in the cycle the access is accepted, so both carry the
  // same epoch
  // a shared write first allocates its line with no byte enabled, before the lock is taken
  logic sh_pre;
  logic sh_write;

  assign sh_pre = (state_q == HShPre) && !halt_i;
  assign sh_write = (state_q == HShWrite) && !halt_i;
  assign amo_wr_valid_o = ((state_q == HWrite) && req_head_i && !halt_i && wr_en_q) || sh_pre ||
                          sh_write;
  // the store buffer allocates for the head's write only in these states
  assign amo_wr_head_o = !halt_i && (((state_q == HWrite) && wr_en_q) || (state_q == HShPre) ||
                                     (state_q == HShWrite));

  always_comb begin
    amo_wr_o = '{addr: addr_q, data: wr_data_q, strb: wr_strb_q, epoch: io_req_i.epoch};
    if (sh_pre || sh_write) begin
      amo_wr_o.epoch = epoch_i;
    end
    if (sh_pre) begin
      amo_wr_o.data = '0;
      amo_wr_o.strb = '0;
    end
  end

  // fwd read of the whole beat that holds the element
  assign amo_rd_valid_o = ((state_q == HRead) || (state_q == HShRead)) && !halt_i;
  assign amo_rd_o = '{
          id: id_q,
          addr: {addr_q[AddrW-1:BeatOffW], BeatOffW'(0)},
          len: 8'd0,
          size: 3'(BeatOffW),
          burst: BurstIncr,
          epoch: io_req_i.epoch,
          gen: gen_q
      };

  // head sequencing
  logic shared_req;

  assign shared_req = (io_req_i.kind == IoAtomShared) ||
                      (((io_req_i.kind == IoExclRead) || (io_req_i.kind == IoExclWrite)) &&
                       io_req_i.shared);

  always_comb begin
    state_d = state_q;
    log_alloc = 1'b0;
    log_rd = 1'b0;
    rsp_push_o = 1'b0;
    rsp_o = '0;
    rsp_o.id = id_q;
    rsp_o.gen = gen_q;
    rsp_o.last = 1'b1;

    unique case (state_q)
      HIdle: begin
        if (head_take) begin
          if (shared_req) begin
            state_d = HShWait;
          end else begin
            unique case (io_req_i.kind)
              IoDevRead:   state_d = HLook;
              IoAtomPriv:  state_d = HRead;
              IoExclRead:  state_d = HRead;
              IoExclWrite: state_d = sc_holds ? HWrite : HRsp;
              default:     state_d = HIdle;
            endcase
          end
        end
      end
      HLook: begin
        if (log_hit) begin
          if (log_hit_done) begin
            state_d = HOut;
          end
        end else if (issue_ok) begin
          log_alloc = 1'b1;
          state_d   = HWait;
        end
      end
      HWait: begin
        if (log_hit && log_hit_done) begin
          state_d = HOut;
        end
      end
      HOut: begin
        if (rsp_room_i) begin
          log_rd  = 1'b1;
          state_d = HOutWait;
        end
      end
      HOutWait: begin
        if (log_rd_valid && !log_rd_fatal) begin
          // a logged load-reserved answers like a device read
          rsp_push_o = !rsp_push_dw_i;
          rsp_o.data = log_rd_data;
          rsp_o.resp = log_rd_resp;
          rsp_o.last = (8'(beat_q) == len_q);
          if (rsp_push_o) begin
            state_d = rsp_o.last ? HIdle : HOut;
          end
        end else if (log_rd_valid) begin
          state_d = HIdle;
        end
      end
      HRead: begin
        if (amo_rd_valid_o && amo_rd_ready_i) begin
          state_d = HReadWait;
        end
      end
      HReadWait: begin
        if (amo_rsp_take_i) begin
          state_d = (kind_q == IoExclRead) ? HRsp : HCalc;
        end
      end
      HShWait: begin
        if (log_hit) begin
          if (log_hit_done) begin
            state_d = (kind_q == IoExclRead) ? HOut : HShLog;
          end
        end else if (issue_ok) begin
          state_d = (kind_q == IoExclRead) ? HShRead : HShPre;
        end
      end
      HShLog: begin
        log_rd  = 1'b1;
        state_d = HShLogWait;
      end
      HShLogWait: begin
        if (log_rd_valid) begin
          state_d = log_rd_fatal ? HIdle : HShCalc;
        end
      end
      HShPre: begin
        if (amo_wr_ready_i) begin
          state_d = HShLock;
        end
      end
      HShLock: begin
        if (lock_held_i) begin
          if (replay_q) begin
            state_d = HShWrite;
          end else begin
            state_d = (kind_q == IoExclWrite) ? HShCalc : HShRead;
          end
        end
      end
      HShRead: begin
        if (amo_rd_valid_o && amo_rd_ready_i) begin
          state_d = HShReadWait;
        end
      end
      HShReadWait: begin
        if (amo_rsp_take_i) begin
          state_d   = (kind_q == IoExclRead) ? HRsp : HShCalc;
          log_alloc = (kind_q == IoExclRead);
        end
      end
      HShCalc: begin
        log_alloc = !replay_q;
        if (!sh_write_need) begin
          state_d = HRsp;
        end else begin
          state_d = replay_q ? HShPre : HShWrite;
        end
      end
      HShWrite: begin
        if (amo_wr_ready_i) begin
          state_d = HShClose;
        end
      end
      HShClose: begin
        if (view_i.boundary <= count_q + 1'b1) begin
          state_d = HRsp;
        end
      end
      HCalc: begin
        state_d = HWrite;
      end
      HWrite: begin
        if (head_accept) begin
          state_d = HRsp;
        end
      end
      HRsp: begin
        if (r_owed_q) begin
          rsp_push_o = !rsp_push_dw_i && rsp_room_i;
          rsp_o.data = old_q;
          rsp_o.resp = resp_q;
        end else if (b_owed_q) begin
          rsp_push_o = !rsp_push_dw_i && rsp_room_i;
          rsp_o.is_b = 1'b1;
          rsp_o.resp = b_resp_q;
          if (rsp_push_o) begin
            state_d = HIdle;
          end
        end else begin
          state_d = HIdle;
        end
      end
      default: state_d = HIdle;
    endcase

    // a halt drops the head and every answer it owes, an issued read still fills its log entry
    if (halt_i) begin
      state_d = HIdle;
      rsp_push_o = 1'b0;
      log_alloc = 1'b0;
    end
  end

  // new value of a shared access, from the read under the lock or from the log on a replay

  always_comb begin
    if (kind_q == IoExclWrite) begin
      sh_write_need = replay_q ? (resp_q == RespExOkay) : sc_ok_q;
    end else begin
      sh_write_need = alu_write && (resp_q == RespOkay);
    end
  end

  assign log_put = log_alloc && ((state_q == HShCalc) || (state_q == HShReadWait));

  // head registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= HIdle;
      kind_q      <= IoDevRead;
      id_q        <= '0;
      addr_q      <= '0;
      len_q       <= '0;
      size_q      <= '0;
      burst_q     <= BurstIncr;
      atop_q      <= '0;
      operand_q   <= '0;
      gen_q       <= 1'b0;
      count_q     <= '0;
      beat_q      <= '0;
      idx_q       <= '0;
      old_q       <= '0;
      resp_q      <= RespOkay;
      r_owed_q    <= 1'b0;
      b_owed_q    <= 1'b0;
      b_resp_q    <= RespOkay;
      wr_en_q     <= 1'b0;
      wr_data_q   <= '0;
      wr_strb_q   <= '0;
      res_valid_q <= 1'b0;
      res_line_q  <= '0;
    end else begin
      state_q <= state_d;

      if (head_take) begin
        kind_q    <= io_req_i.kind;
        id_q      <= io_req_i.id;
        addr_q    <= io_req_i.addr;
        len_q     <= io_req_i.len;
        size_q    <= io_req_i.size;
        burst_q   <= io_req_i.burst;
        atop_q    <= io_req_i.atop;
        operand_q <= io_req_i.data;
        gen_q     <= io_req_i.gen;
        count_q   <= retired_i;
        beat_q    <= '0;
        old_q     <= '0;
        r_owed_q  <= 1'b0;
        b_owed_q  <= 1'b0;
        resp_q    <= RespOkay;
        b_resp_q  <= RespOkay;
        wr_en_q   <= 1'b0;
        replay_q  <= 1'b0;
        sc_ok_q   <= 1'b0;
        if (shared_req) begin
          wr_data_q <= io_req_i.data;
          wr_strb_q <= io_req_i.strb;
        end else if (io_req_i.kind == IoExclWrite) begin
          // a store-conditional without its reservation fails and writes nothing
          b_owed_q  <= 1'b1;
          b_resp_q  <= sc_holds ? RespExOkay : RespOkay;
          wr_en_q   <= sc_holds;
          wr_data_q <= io_req_i.data;
          wr_strb_q <= io_req_i.strb;
        end
      end
      if (excl_take) begin
        res_valid_q <= 1'b0;
      end

      // shared access found in the log
      if ((state_q == HShWait) && log_hit && log_hit_done) begin
        replay_q <= 1'b1;
      end
      if ((state_q == HShLogWait) && log_rd_valid) begin
        old_q  <= log_rd_data;
        resp_q <= log_rd_resp;
      end
      if ((state_q == HShLock) && lock_held_i && !replay_q && (kind_q == IoExclWrite)) begin
        sc_ok_q <= res_valid_i && (res_line_i == addr_q[AddrW-1:LineOffW]);
        resp_q <= (res_valid_i && (res_line_i == addr_q[AddrW-1:LineOffW])) ? RespExOkay : RespOkay;
      end
      if (state_q == HShCalc) begin
        b_owed_q <= 1'b1;
        b_resp_q <= resp_q;
        if (kind_q == IoExclWrite) begin
          wr_en_q <= sh_write_need;
        end else begin
          wr_en_q   <= sh_write_need;
          wr_data_q <= alu_new;
          wr_strb_q <= alu_strb;
          r_owed_q  <= alu_returns;
        end
      end

      // old value of a private atomic or exclusive
      if (amo_rsp_take_i) begin
        old_q  <= rd_rsp_i.data;
        resp_q <= (rd_rsp_i.resp == RespOkay) ? RespOkay : RespSlvErr;
        if (kind_q == IoExclRead) begin
          r_owed_q <= 1'b1;
          if (rd_rsp_i.resp == RespOkay) begin
            resp_q <= RespExOkay;
            if (state_q == HReadWait) begin
              res_valid_q <= 1'b1;
              res_line_q  <= addr_q[AddrW-1:LineOffW];
            end
          end
        end
      end

      // new value of a private atomic, nothing is written after a read error
      if (state_q == HCalc) begin
        wr_en_q   <= alu_write && (resp_q == RespOkay);
        wr_data_q <= alu_new;
        wr_strb_q <= alu_strb;
        r_owed_q  <= alu_returns;
        b_owed_q  <= 1'b1;
        b_resp_q  <= resp_q;
      end

      if ((state_q == HLook) || (state_q == HShWait)) begin
        idx_q <= log_alloc ? log_alloc_idx : log_hit_idx;
      end

      if (rsp_push_o && (state_q == HOutWait)) begin
        beat_q <= beat_q + 1'b1;
      end
      if (rsp_push_o && (state_q == HRsp) && r_owed_q) begin
        r_owed_q <= 1'b0;
      end

      if (discard_i) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  eb_io_log #(
      .Pair(Pair)
  ) u_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .look_count_i   (count_q),
      .hit_o          (log_hit),
      .hit_idx_o      (log_hit_idx),
      .hit_done_o     (log_hit_done),
      .hit_len_o      (log_hit_len),
      .free_o         (log_free),
      .alloc_i        (log_alloc),
      .alloc_issue_i  (state_q == HLook),
      .alloc_count_i  (count_q),
      .alloc_req_i    ('{addr: addr_q, len: len_q, size: size_q, burst: burst_q, tag: '0}),
      .alloc_idx_o    (log_alloc_idx),
      .ird_valid_o    (ird_valid_o),
      .ird_o          (ird_o),
      .ird_ready_i    (ird_ready_i),
      .ird_rsp_valid_i(ird_rsp_valid_i),
      .ird_rsp_i      (ird_rsp_i),
      .ird_rsp_addr_o (ird_rsp_addr_o),
      .put_i          (log_put),
      .put_idx_i      (log_alloc_idx),
      .put_data_i     (put_data),
      .put_resp_i     (put_resp),
      .rd_i           (log_rd),
      .rd_idx_i       (idx_q),
      .rd_beat_i      (beat_q),
      .rd_valid_o     (log_rd_valid),
      .rd_data_o      (log_rd_data),
      .rd_resp_o      (log_rd_resp),
      .rd_fatal_o     (log_rd_fatal),
      .view_i         (view_i),
      .fenced_i       (fenced_i),
      .busy_o         (log_busy_unused),
      .inj_i          (inj_i),
      .inj_done_o     (inj_done_o),
      .err_o          (log_err_o)
  );

  assign fatal_o = log_rd_fatal;

  // lock and reservation of shared accesses

  always_comb begin
    if (state_q == HShReadWait) begin
      put_data = rd_rsp_i.data;
      put_resp = (rd_rsp_i.resp == RespOkay) ? RespExOkay : RespSlvErr;
    end else begin
      put_data = old_q;
      put_resp = resp_q;
    end
  end

  assign lock_req_o = (state_q == HShLock) && !halt_i;
  assign lock_line_o = addr_q[AddrW-1:LineOffW];
  assign lock_free_now = lock_own_q &&
      (((state_q == HShCalc) && !replay_q && !sh_write_need) ||
       (view_i.commit && (view_i.commit_count > lock_count_q)) || fenced_i ||
       (halt_i && !lock_logged_q));
  assign lock_release_o = lock_free_now;
  assign res_set_o = (state_q == HShReadWait) && amo_rsp_take_i && (kind_q == IoExclRead) &&
                     (rd_rsp_i.resp == RespOkay);
  assign res_line_o = addr_q[AddrW-1:LineOffW];
  assign res_clear_o = ((state_q == HShCalc) && !replay_q && (kind_q == IoExclWrite)) || res_drop_q;

  // a shared store-conditional clears the shared reservation once it holds the lock, every other
  // exclusive and every rollback clears it a cycle after its take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_drop_q <= 1'b0;
    end else begin
      res_drop_q <= discard_i ||
                    (excl_take && !((io_req_i.kind == IoExclWrite) && io_req_i.shared));
    end
  end

  // the capture unit answers the reads accepted behind a shared access after the access, so
  // they are kept out of fwd until its own read has gone ahead of them
  assign cap_rd_hold_o = ((state_q == HShWait) || (state_q == HShPre) || (state_q == HShLock)) &&
                         ((kind_q == IoExclRead) || ((kind_q == IoAtomShared) && alu_returns));

  // the count behind the access is formed ahead of the close, off the epoch decision path
  assign close_after_o = (state_q == HShClose) && !halt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_count_o <= '0;
    end else begin
      after_count_o <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_own_q    <= 1'b0;
      lock_logged_q <= 1'b0;
      lock_count_q  <= '0;
    end else begin
      if (lock_free_now) begin
        lock_own_q <= 1'b0;
      end else if ((state_q == HShLock) && lock_held_i && !lock_own_q) begin
        lock_own_q    <= 1'b1;
        lock_logged_q <= replay_q;
        lock_count_q  <= count_q;
      end
      if (log_put) begin
        lock_logged_q <= 1'b1;
      end
    end
  end


  assign head_ready_o = head_ready;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  // verilator lint_on UNUSEDSIGNAL
  assign unused = ^{
    cmp_i, io_req_i.last, log_hit_len, log_busy_unused, rd_rsp_i.id, rd_rsp_i.gen,
    rd_rsp_i.last, idx_q
  };

  `EB_ASSERT(
      CountStableWhileWaiting,
      ((state_q == HLook) || (state_q == HWait)) && !halt_i && !view_i.restart |-> retired_i == count_q)
  `EB_ASSERT(AmoWriteWithAccept,
             amo_wr_valid_o && amo_wr_ready_i && (state_q == HWrite) |-> head_accept)
  `EB_ASSERT(TakeOnlyWhenWaiting,
             amo_rsp_take_i |-> (state_q == HReadWait) || (state_q == HShReadWait))
  `EB_ASSERT(LockOwnHeld, lock_own_q |-> lock_held_i)
  `EB_ASSERT(SharedWriteLocked, sh_write |-> lock_held_i)
  `EB_ASSERT(OneReservation, res_set_o |-> !res_valid_q)
  `EB_ASSERT(HoldWithoutRead, cap_rd_hold_o |-> !amo_rd_valid_o)

endmodule
