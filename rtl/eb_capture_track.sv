`include "eb_assert.svh"

module eb_capture_track
  import eb_pkg::*;
#(
    parameter int unsigned Entries = 8,
    parameter int unsigned BeatW = 9,
    parameter int unsigned Ports = 4,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned CntW = $clog2(Entries + 1),
    localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // allocation in request order
    input  logic                  alloc_i,
    input  core_id_t              alloc_id_i,
    input  logic      [      1:0] alloc_dest_i,
    input  seq_t                  alloc_seq_i,
    input  logic                  alloc_by_write_i,
    input  logic      [BeatW-1:0] alloc_beats_i,
    input  axi_resp_e             alloc_resp_i,
    output logic                  room_o,
    output logic                  room2_o,
    output logic                  room3_o,
    output logic                  empty_o,

    // per port, the oldest entry that matches
    input  logic     [Ports-1:0]      match_any_i,
    input  logic     [Ports-1:0][1:0] match_dest_i,
    input  logic     [Ports-1:0]      match_use_id_i,
    input  core_id_t [Ports-1:0]      match_id_i,
    output logic     [Ports-1:0]      found_o,
    output logic     [Ports-1:0]      exists_o,
    output core_id_t [Ports-1:0]      found_id_o,

    // the entry found on the selected port, one beat of which is answered on consume
    input  logic      [PortW-1:0] consume_port_i,
    input  logic                  consume_i,
    output core_id_t              sel_id_o,
    output seq_t                  sel_seq_o,
    output logic                  sel_by_write_o,
    output logic                  sel_last_o,
    output axi_resp_e             sel_resp_o
);

  localparam int unsigned Slots = 1 << PortW;

  typedef struct packed {
    core_id_t         id;
    logic [1:0]       dest;
    seq_t             seq;
    logic             by_write;
    logic [BeatW-1:0] beats;
    axi_resp_e        resp;
  } entry_t;

  entry_t [Entries-1:0]           entry_q;
  logic   [Entries-1:0]           valid_q;
  logic   [   IdxW-1:0]           head_q;
  logic   [   IdxW-1:0]           tail_q;
  logic   [   CntW-1:0]           used_q;
  logic   [Entries-1:0]           blocked;
  logic   [  Slots-1:0][IdxW-1:0] found_idx;
  logic   [  Slots-1:0]           found_last;
  logic   [   IdxW-1:0]           consume_idx;
  logic                           consume_last;
  logic                           retire_head;

  // an entry waits while an older entry is unanswered, so that answers keep the acceptance
  // order whatever their ids
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic [IdxW-1:0] age_i;
      age_i = IdxW'(i) - head_q;
      blocked[i] = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        logic [IdxW-1:0] age_j;
        age_j = IdxW'(j) - head_q;
        if (valid_q[j] && (age_j < age_i)) begin
          blocked[i] = 1'b1;
        end
      end
    end
  end

  // searches, oldest first from the head
  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic [Entries-1:0] match;

    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        match[i] = valid_q[i] &&
                   (match_any_i[p] || ((entry_q[i].dest == match_dest_i[p]) &&
                                       (!match_use_id_i[p] || (entry_q[i].id == match_id_i[p]))));
      end
    end

    always_comb begin
      // verilator lint_off UNUSEDSIGNAL
      logic [2*Entries-1:0] doubled;
      // verilator lint_on UNUSEDSIGNAL
      logic [  Entries-1:0] rotated;
      logic [     IdxW-1:0] offset;
      doubled = {match, match} >> head_q;
      rotated = doubled[Entries-1:0];
      offset  = '0;
      for (int i = Entries - 1; i >= 0; i--) begin
        if (rotated[i]) begin
          offset = IdxW'(i);
        end
      end
      found_idx[p] = head_q + offset;
      exists_o[p]  = |rotated;
      found_o[p]   = exists_o[p] && !blocked[found_idx[p]];
    end

    assign found_id_o[p] = entry_q[found_idx[p]].id;
    assign found_last[p] = (entry_q[found_idx[p]].beats == BeatW'(1));
  end

  // unused port slots find the head, so the selection never reads past the ports
  for (genvar p = Ports; p < Slots; p++) begin : g_spare
    assign found_idx[p]  = head_q;
    assign found_last[p] = 1'b0;
  end

  assign consume_idx    = found_idx[consume_port_i];
  assign consume_last   = found_last[consume_port_i];
  assign sel_id_o       = entry_q[consume_idx].id;
  assign sel_seq_o      = entry_q[consume_idx].seq;
  assign sel_by_write_o = entry_q[consume_idx].by_write;
  assign sel_last_o     = consume_last;
  assign sel_resp_o     = entry_q[consume_idx].resp;

  // the head moves past answered entries, holes wait for it
  assign retire_head    = (used_q != '0) && !valid_q[head_q];
  assign room_o         = used_q != CntW'(Entries);
  assign room2_o        = used_q < CntW'(Entries - 1);
  assign room3_o        = used_q < CntW'(Entries - 2);
  assign empty_o        = (valid_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      used_q  <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      used_q  <= '0;
    end else begin
      if (consume_i && consume_last) begin
        valid_q[consume_idx] <= 1'b0;
      end
      if (alloc_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (retire_head) begin
        head_q <= head_q + 1'b1;
      end
      used_q <= used_q + CntW'(alloc_i) - CntW'(retire_head);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      if (alloc_i) begin
        entry_q[tail_q] <= '{
            id: alloc_id_i,
            dest: alloc_dest_i,
            seq: alloc_seq_i,
            by_write: alloc_by_write_i,
            beats: alloc_beats_i,
            resp: alloc_resp_i
        };
      end
      if (consume_i && !consume_last) begin
        entry_q[consume_idx].beats <= entry_q[consume_idx].beats - 1'b1;
      end
    end
  end

  `EB_ASSERT_INIT(a_pow2, (1 << IdxW) == Entries)
  `EB_ASSERT(a_alloc_room, alloc_i && !flush_i |-> room_o)
  `EB_ASSERT(a_consume_found,
             consume_i && !flush_i |-> (int'(consume_port_i) < Ports) && found_o[consume_port_i])
  `EB_ASSERT(a_alloc_slot_free, alloc_i && !flush_i |-> !valid_q[tail_q])
  `EB_ASSERT(a_flush_empties, flush_i |=> empty_o && room_o)

endmodule
