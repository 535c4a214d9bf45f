`include "eb_assert.svh"

// verilator lint_off SYNCASYNCNET
// the request ready is gated with rst_ni so that nothing is accepted while reset is asserted
module eb_io
  import eb_pkg::*;
#(
    parameter pair_t Pair = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // main core's capture
    input  logic    io_req_valid_i,
    input  io_req_t io_req_i,
    output logic    io_req_ready_o,
    output logic    io_rsp_valid_o,
    output io_rsp_t io_rsp_o,
    input  logic    io_rsp_ready_i,

    // state of the pair
    input count_t      retired_i,
    input epoch_t      epoch_i,
    input cmp_status_t cmp_i,
    input epoch_view_t view_i,
    input logic        halt_i,
    input logic        discard_i,
    input logic        fenced_i,
    input fw_table_t   fw_i,
    input domain_t     domain_i,
    input line_cnt_t   undrained_i,

    // closes and commit deferral
    output logic   store_close_o,
    output logic   close_front_o,
    output logic   commit_defer_o,
    input  logic   store_i,
    input  epoch_t store_epoch_i,

    // released device writes
    output logic     dwr_valid_o,
    output mwr_req_t dwr_o,
    input  logic     dwr_ready_i,
    input  logic     dwr_rsp_valid_i,
    input  mwr_rsp_t dwr_rsp_i,

    // device reads
    output logic     ird_valid_o,
    output mrd_req_t ird_o,
    input  logic     ird_ready_i,
    input  logic     ird_rsp_valid_i,
    input  mrd_rsp_t ird_rsp_i,

    // private atomics and exclusives: a read through fwd, ordered with the capture's reads
    output logic    amo_rd_valid_o,
    output rd_req_t amo_rd_o,
    input  logic    amo_rd_ready_i,
    input  logic    cap_rd_fire_i,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    input  logic    cap_rsp_ready_i,
    output logic    amo_rsp_take_o,

    // private atomics and exclusives: the write into the store buffer
    output logic   amo_wr_valid_o,
    output sb_wr_t amo_wr_o,
    input  logic   amo_wr_ready_i,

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

    // errors
    input  inj_cfg_t inj_i,
    output logic     inj_done_o,
    output err_evt_t err_o,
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

  // request decode
  logic req_dw;
  logic req_head;
  logic excl_shared;
  req_class_e excl_cls;
  err_kind_e excl_err_unused;
  axi_resp_e excl_resp_unused;

  // verilator lint_off PINCONNECTEMPTY
  // only the class of an exclusive access is needed, capture has already checked its shape
  eb_capture_class u_excl_class (
      .addr_i    (io_req_i.addr),
      .len_i     (io_req_i.len),
      .size_i    (io_req_i.size),
      .burst_i   (io_req_i.burst),
      .atomic_i  (1'b1),
      .fw_i      (fw_i),
      .domain_i  (domain_i),
      .cls_o     (excl_cls),
      .err_o     (excl_err_unused),
      .resp_o    (excl_resp_unused),
      .burst_ok_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign excl_shared = (excl_cls == ClsAtomShared);
  assign req_dw = io_req_valid_i && (io_req_i.kind == IoDevWrite);
  assign req_head = io_req_valid_i && (io_req_i.kind != IoDevWrite);

  // response queue towards capture
  logic    rsp_push_dw;
  logic    rsp_push_head;
  io_rsp_t rsp_head;
  io_rsp_t rsp_in;
  logic    rsp_room;
  // verilator lint_off UNUSEDSIGNAL
  // the queue is only ever asked for one free place
  logic [$clog2(IoRspDepth+1)-1:0] rsp_count;
  // verilator lint_on UNUSEDSIGNAL

  // device writes
  logic dw_mid_q;
  logic dw_ep_valid_q;
  epoch_t dw_ep_q;
  logic [IoHoldCntW-1:0] hold_free;
  logic hold_idle;
  logic hold_has_open;
  logic dw_room;
  logic dw_accept;
  epoch_t oldest_q;

  assign dw_room = dw_mid_q || (32'(hold_free) >= 32'(io_req_i.len) + 1);
  assign dw_accept = req_dw && !halt_i && dw_room && (!io_req_i.last || rsp_room);
  assign rsp_push_dw = dw_accept && io_req_i.last;

  eb_io_hold u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(dw_accept),
      .push_beat_i(
      '{
          addr: io_req_i.addr,
          len: io_req_i.len,
          size: io_req_i.size,
          burst: io_req_i.burst,
          data: io_req_i.data,
          strb: io_req_i.strb,
          last: io_req_i.last,
          epoch: io_req_i.epoch
      }
      ),
      .free_o(hold_free),
      .view_i(view_i),
      .discard_i(discard_i),
      .epoch_i(epoch_i),
      .oldest_i(oldest_q),
      .has_open_o(hold_has_open),
      .undrained_i(undrained_i),
      .dwr_valid_o(dwr_valid_o),
      .dwr_o(dwr_o),
      .dwr_ready_i(dwr_ready_i),
      .dwr_rsp_valid_i(dwr_rsp_valid_i),
      .dwr_rsp_i(dwr_rsp_i),
      .idle_o(hold_idle),
      .store_i(store_i),
      .store_epoch_i(store_epoch_i),
      .commit_defer_o(commit_defer_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_mid_q      <= 1'b0;
      dw_ep_valid_q <= 1'b0;
      dw_ep_q       <= '0;
      oldest_q      <= '0;
    end else begin
      if (halt_i) begin
        dw_mid_q      <= 1'b0;
        dw_ep_valid_q <= 1'b0;
      end else if (dw_accept) begin
        dw_mid_q <= !io_req_i.last;
        if (io_req_i.last) begin
          dw_ep_valid_q <= 1'b1;
          dw_ep_q       <= io_req_i.epoch;
        end
      end
      if (fenced_i) begin
        oldest_q <= '0;
      end else if (view_i.commit) begin
        oldest_q <= view_i.commit_epoch + 1'b1;
      end
    end
  end

  // the next ordinary store closes in front while this epoch holds a device write
  assign store_close_o = dw_ep_valid_q && (dw_ep_q == epoch_i) && !halt_i;

  // a write that finds the queue full closes the epoch that holds the queued writes
  assign close_front_o = req_dw && !halt_i && !dw_room && hold_has_open;

  // head access: device reads, atomics and exclusives, one at a time
  head_state_e state_q, state_d;
  io_kind_e kind_q;
  core_id_t id_q;
  addr_t addr_q;
  logic [7:0] len_q;
  logic [2:0] size_q;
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
  err_evt_t log_err;

  // reservation of private exclusives
  logic res_valid_q;
  line_addr_t res_line_q;

  // fwd read steering
  logic [3:0] ahead_q;
  logic [3:0] skip_q;
  logic rd_wait_q;
  logic cap_last;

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
                    (undrained_i == '0) && hold_idle && log_free;

  // request acceptance by the head
  logic head_accept;
  logic head_take;
  logic sc_holds;

  assign sc_holds = res_valid_q && (res_line_q == io_req_i.addr[AddrW-1:LineOffW]) && !excl_shared;

  always_comb begin
    head_accept = 1'b0;
    if (req_head && !halt_i) begin
      if (state_q == HIdle) begin
        unique case (io_req_i.kind)
          IoAtomPriv:  head_accept = 1'b0;
          IoExclWrite: head_accept = !sc_holds;
          default:     head_accept = 1'b1;
        endcase
      end else if (state_q == HWrite) begin
        head_accept = !wr_en_q || amo_wr_ready_i;
      end
    end
  end

  assign head_take = req_head && !halt_i && (state_q == HIdle);
  assign io_req_ready_o = rst_ni && (dw_accept || head_accept);

  // the private write enters the buffer in the cycle the access is accepted, so both carry the
  // same epoch
  // a shared write first allocates its line with no byte enabled, before the lock is taken
  logic sh_pre;
  logic sh_write;

  assign sh_pre = (state_q == HShPre) && !halt_i;
  assign sh_write = (state_q == HShWrite) && !halt_i;
  assign amo_wr_valid_o = ((state_q == HWrite) && req_head && !halt_i && wr_en_q) || sh_pre ||
                          sh_write;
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

  assign cap_last = rd_rsp_valid_i && cap_rsp_ready_i && rd_rsp_i.last && !amo_rsp_take_o;
  assign amo_rsp_take_o = rd_wait_q && (skip_q == '0) && rd_rsp_valid_i && !halt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q   <= '0;
      skip_q    <= '0;
      rd_wait_q <= 1'b0;
    end else if (discard_i || halt_i) begin
      ahead_q   <= '0;
      skip_q    <= '0;
      rd_wait_q <= 1'b0;
    end else begin
      ahead_q <= ahead_q + 4'(cap_rd_fire_i) - 4'(cap_last);
      if (amo_rd_valid_o && amo_rd_ready_i) begin
        rd_wait_q <= 1'b1;
        skip_q    <= ahead_q - 4'(cap_last);
      end else if (amo_rsp_take_o) begin
        rd_wait_q <= 1'b0;
      end else if (cap_last && (skip_q != '0)) begin
        skip_q <= skip_q - 1'b1;
      end
    end
  end

  // head sequencing
  logic shared_req;

  assign shared_req = (io_req_i.kind == IoAtomShared) ||
                      (((io_req_i.kind == IoExclRead) || (io_req_i.kind == IoExclWrite)) &&
                       excl_shared);

  always_comb begin
    state_d = state_q;
    log_alloc = 1'b0;
    log_rd = 1'b0;
    rsp_push_head = 1'b0;
    rsp_head = '0;
    rsp_head.id = id_q;
    rsp_head.gen = gen_q;
    rsp_head.last = 1'b1;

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
        if (rsp_room) begin
          log_rd  = 1'b1;
          state_d = HOutWait;
        end
      end
      HOutWait: begin
        if (log_rd_valid && !log_rd_fatal) begin
          // a logged load-reserved answers like a device read
          rsp_push_head = !rsp_push_dw;
          rsp_head.data = log_rd_data;
          rsp_head.resp = log_rd_resp;
          rsp_head.last = (8'(beat_q) == len_q);
          if (rsp_push_head) begin
            state_d = rsp_head.last ? HIdle : HOut;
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
        if (amo_rsp_take_o) begin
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
        if (amo_rsp_take_o) begin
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
          rsp_push_head = !rsp_push_dw && rsp_room;
          rsp_head.data = old_q;
          rsp_head.resp = resp_q;
        end else if (b_owed_q) begin
          rsp_push_head = !rsp_push_dw && rsp_room;
          rsp_head.is_b = 1'b1;
          rsp_head.resp = b_resp_q;
          if (rsp_push_head) begin
            state_d = HIdle;
          end
        end else begin
          state_d = HIdle;
        end
      end
      default: state_d = HIdle;
    endcase

    // a halt drops the head, the log entry of an issued read still takes its data
    if (halt_i && (state_q != HOutWait) && (state_q != HShLogWait)) begin
      state_d = HIdle;
      rsp_push_head = 1'b0;
      log_alloc = 1'b0;
    end
    if (halt_i && (state_q == HShLogWait)) begin
      state_d = HIdle;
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
          b_owed_q    <= 1'b1;
          b_resp_q    <= sc_holds ? RespExOkay : RespOkay;
          wr_en_q     <= sc_holds;
          wr_data_q   <= io_req_i.data;
          wr_strb_q   <= io_req_i.strb;
          res_valid_q <= 1'b0;
        end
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
      if (amo_rsp_take_o) begin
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

      if (rsp_push_head && (state_q == HOutWait)) begin
        beat_q <= beat_q + 1'b1;
      end
      if (rsp_push_head && (state_q == HRsp) && r_owed_q) begin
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
      .alloc_req_i    ('{addr: addr_q, len: len_q, size: size_q, burst: BurstIncr, tag: '0}),
      .alloc_idx_o    (log_alloc_idx),
      .ird_valid_o    (ird_valid_o),
      .ird_o          (ird_o),
      .ird_ready_i    (ird_ready_i),
      .ird_rsp_valid_i(ird_rsp_valid_i),
      .ird_rsp_i      (ird_rsp_i),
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
      .err_o          (log_err)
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
  assign res_set_o = (state_q == HShReadWait) && amo_rsp_take_o && (kind_q == IoExclRead) &&
                     (rd_rsp_i.resp == RespOkay);
  assign res_line_o = addr_q[AddrW-1:LineOffW];
  assign res_clear_o = (state_q == HShCalc) && !replay_q && (kind_q == IoExclWrite);
  assign close_after_o = (state_q == HShClose) && !halt_i;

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

  // responses
  assign rsp_in = rsp_push_dw ? io_rsp_t
'{is_b: 1'b1, id: io_req_i.id, data: '0, resp: RespOkay, last: 1'b1, gen: io_req_i.gen}
      : rsp_head;

  eb_fifo #(
      .Width($bits(io_rsp_t)),
      .Depth(IoRspDepth)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rsp_push_dw || rsp_push_head),
      .push_data_i (rsp_in),
      .push_ready_o(rsp_room),
      .pop_valid_o (io_rsp_valid_o),
      .pop_data_o  (io_rsp_o),
      .pop_ready_i (io_rsp_ready_i),
      .count_o     (rsp_count)
  );

  // error events: log ecc and manager errors of device reads, then refused shared accesses
  err_evt_t err_q;
  err_evt_t err_hold_q;
  err_evt_t mgr_evt;
  err_evt_t refuse_evt;

  always_comb begin
    mgr_evt = '0;
    mgr_evt.valid = ird_rsp_valid_i && (ird_rsp_i.resp != RespOkay);
    mgr_evt.kind = ErrMgrResp;
    mgr_evt.pair = Pair;
    mgr_evt.addr = ird_o.addr;
    refuse_evt = '0;
    refuse_evt.valid = head_take && ((io_req_i.kind == IoAtomShared) ||
        (((io_req_i.kind == IoExclRead) || (io_req_i.kind == IoExclWrite)) && excl_shared));
    refuse_evt.kind = ErrMgrResp;
    refuse_evt.pair = Pair;
    refuse_evt.addr = io_req_i.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= '0;
      err_hold_q <= '0;
    end else if (log_err.valid) begin
      err_q      <= log_err;
      err_hold_q <= mgr_evt.valid ? mgr_evt : refuse_evt;
    end else if (err_hold_q.valid) begin
      err_q      <= err_hold_q;
      err_hold_q <= mgr_evt.valid ? mgr_evt : refuse_evt;
    end else if (mgr_evt.valid) begin
      err_q      <= mgr_evt;
      err_hold_q <= refuse_evt;
    end else begin
      err_q <= refuse_evt;
    end
  end

  assign err_o = err_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  // verilator lint_on UNUSEDSIGNAL
  assign unused = ^{cmp_i, excl_err_unused, excl_resp_unused, log_hit_len, log_busy_unused,
                    rd_rsp_i.id, rd_rsp_i.gen, rd_rsp_i.last, idx_q};

  `EB_ASSERT(
      CountStableWhileWaiting,
      ((state_q == HLook) || (state_q == HWait)) && !halt_i && !view_i.restart |-> retired_i == count_q)
  `EB_ASSERT(AmoWriteWithAccept,
             amo_wr_valid_o && amo_wr_ready_i && (state_q == HWrite) |-> io_req_ready_o)
  `EB_ASSERT(RspNeverLost, (rsp_push_dw || rsp_push_head) |-> rsp_room)
  `EB_ASSERT(TakeOnlyWhenWaiting,
             amo_rsp_take_o |-> rd_wait_q && ((state_q == HReadWait) || (state_q == HShReadWait)))
  `EB_ASSERT(LockOwnHeld, lock_own_q |-> lock_held_i)
  `EB_ASSERT(SharedWriteLocked, sh_write |-> lock_held_i)
  `EB_ASSERT(AheadNoWrap, !(ahead_q == '1 && cap_rd_fire_i))

endmodule
