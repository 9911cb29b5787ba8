// dl_core_align: fetch buffer and AL stage. The buffer is a FIFO of BufEntries 8-byte blocks,
// allocated in request order when IF sends a fetch (or makes an error block) and filled in the
// same order by the fetch responses; a block carries its address, its first and last valid
// halfword (a predicted-taken branch ends it), the prediction and the history it used, and its
// error bit (an erroneous block's data reads as zero, so each of its halfwords is a 16-bit
// instruction with fetch_err).
// AL, combinational from the buffer registers: the halfwords of the head block from the read
// position, followed by those of the next block, form a window of four; slot 0 starts at the
// window's first halfword, slot 1 right after it; a 32-bit instruction may take its second
// halfword from the next block. RVC instructions are expanded (illegal ones give instr = 0).
// issue_i offers slot 0, or slots 0 and 1, consumed at the clock edge unless issue_stall_i is
// high; both arrive late and only select among next states of the read side and the space flag
// computed from registers (the offer among taking none, one or two slots, then the stall); a
// block is freed with its last halfword. A predicted branch end on the first half of a 32-bit
// instruction cannot be delivered: in slot 0, fix_valid_o refetches it without prediction
// (and its BTB entry is removed); in slot 1 it waits. flush_i empties the buffer at the edge;
// hold_i ignores issue_i (responses are still written into their allocated entries).
module dl_core_align #(
  parameter dl_pkg::dl_cfg_t Cfg = dl_pkg::DlCfgFlowOffload,
  parameter int unsigned BufEntries = 4
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,  // disable iff counts as a sync use
  // verilator lint_on SYNCASYNCNET
  input logic hold_i,
  input logic flush_i,
  // allocation from IF, in request order
  input logic alloc_i,  // a block is allocated if alloc_ready_i (or alloc_local_i)
  input logic alloc_ready_i,  // late: the fetch request is accepted
  input logic alloc_local_i,  // error block, no response, no request: needs no ready
  input logic [31:1] alloc_pc_i,  // block and first halfword
  input logic alloc_taken_i,
  input logic [1:0] alloc_end_i,
  input logic [31:1] alloc_target_i,
  input logic [dl_core_pkg::GhrBits-1:0] alloc_ghr_i,
  output logic space_o,
  // fetch responses
  input logic rsp_valid_i,
  input logic [dl_pkg::FetchBits-1:0] rsp_data_i,
  input logic rsp_err_i,
  input logic drop_rsp_i,
  // to decode
  output dl_core_pkg::fe_instr_t [1:0] instr_o,
  input logic [1:0] issue_i,  // offered slots
  input logic issue_stall_i,  // late: the back end stalls, issue_i is not consumed
  // refetch of a mispredicted block end
  output logic fix_valid_o,
  output logic [31:1] fix_pc_o,
  output logic [dl_core_pkg::GhrBits-1:0] fix_ghr_o,
  output logic [31:1] fix_end_o
);

  localparam int unsigned GhrBits = dl_core_pkg::GhrBits;
  localparam int unsigned PtrBits = $clog2(BufEntries);
  localparam int unsigned CountBits = PtrBits + 1;
  localparam int unsigned BlockHalfwords = dl_pkg::FetchBits / 16;
  localparam int unsigned Window = 4;  // halfwords of two 32-bit instructions
  localparam logic [1:0] Rvc32Bit = 2'b11;  // instr[1:0] of a 32-bit instruction

  if (!dl_pkg::dl_cfg_valid(Cfg)) begin : gen_cfg_check
    $fatal(1, "dl_core_align: invalid configuration");
  end
  localparam bit SizeOk = dl_pkg::dl_is_pow2(
    BufEntries
  ) && (BufEntries >= 2) && (BlockHalfwords == 4);
  if (!SizeOk) begin : gen_size_check
    $fatal(1, "dl_core_align: BufEntries a power of two >= 2, 64-bit fetch");
  end

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  // ---------------------------------------------------------------------------------------------
  // Buffer registers
  // ---------------------------------------------------------------------------------------------

  logic [BufEntries-1:0] filled_q;
  logic [BufEntries-1:0][3:0][15:0] data_q;
  logic [BufEntries-1:0] err_q;
  logic [BufEntries-1:0][31:3] block_q;
  logic [BufEntries-1:0][1:0] start_q;
  logic [BufEntries-1:0][1:0] end_q;
  logic [BufEntries-1:0] taken_q;
  logic [BufEntries-1:0][31:1] target_q;
  logic [BufEntries-1:0][GhrBits-1:0] ghr_q;

  // Read and allocation positions with a wrap bit: their difference is the count of allocated
  // entries, so that each side is a register of its own and the two late selects (the stall
  // on the read side, the fetch acceptance on the allocation side) never meet.
  count_t rd_pos_q;
  count_t wr_pos_q;
  ptr_t rd_ptr;
  ptr_t wr_ptr;
  ptr_t rsp_ptr_q;
  count_t count;
  logic [1:0] hw_q;  // read position in the head block, unless fresh_q
  logic fresh_q;  // the head block is read from its first valid halfword

  logic fill;
  logic alloc_local;  // an error block is allocated (needs no acceptance)

  assign rd_ptr = rd_pos_q[PtrBits-1:0];
  assign wr_ptr = wr_pos_q[PtrBits-1:0];
  assign count  = wr_pos_q - rd_pos_q;
  // space_o from a register of its own (it gates the fetch request port): the count of the
  // next state, after both late selects.
  logic space_q;
  assign space_o     = space_q;
  assign fill        = rsp_valid_i && !drop_rsp_i;
  assign alloc_local = alloc_i && alloc_local_i && !flush_i;

  // ---------------------------------------------------------------------------------------------
  // Window of the head block H and the next block N
  // ---------------------------------------------------------------------------------------------

  ptr_t                    h_idx;
  ptr_t                    n_idx;
  logic [       1:0]       h_pos;
  logic [       2:0]       h_len;
  logic [       2:0]       n_len;
  logic [Window-1:0]       w_valid;
  logic [Window-1:0][15:0] w_data;
  logic [Window-1:0]       w_in_n;  // the halfword comes from N
  logic [Window-1:0]       w_last;  // it is the last valid halfword of its block
  logic [Window-1:0][ 1:0] w_pos;  // its halfword offset in its block

  assign h_idx = rd_ptr;
  assign n_idx = rd_ptr + ptr_t'(1);
  assign h_pos = fresh_q ? start_q[h_idx] : hw_q;
  assign h_len = {1'b0, end_q[h_idx]} - {1'b0, h_pos} + 3'd1;
  assign n_len = {1'b0, end_q[n_idx]} - {1'b0, start_q[n_idx]} + 3'd1;

  always_comb begin
    for (int unsigned k = 0; k < Window; k++) begin
      logic [2:0] n_off;
      n_off = 3'(k) - h_len;
      if (3'(k) < h_len) begin
        w_in_n[k]  = 1'b0;
        w_pos[k]   = h_pos + 2'(k);
        w_valid[k] = filled_q[h_idx];
        w_data[k]  = data_q[h_idx][w_pos[k]];
        w_last[k]  = (w_pos[k] == end_q[h_idx]);
      end else begin
        w_in_n[k]  = 1'b1;
        w_pos[k]   = start_q[n_idx] + n_off[1:0];
        w_valid[k] = filled_q[h_idx] && filled_q[n_idx] && (n_off < n_len);
        w_data[k]  = data_q[n_idx][w_pos[k]];
        w_last[k]  = (w_pos[k] == end_q[n_idx]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Two instruction slots
  // ---------------------------------------------------------------------------------------------

  logic [1:0]       slot_valid;
  logic [1:0]       slot_is32;
  logic [1:0][ 1:0] slot_first;  // window index of the first halfword
  logic [1:0][ 1:0] slot_last;  // window index of the last halfword
  logic [1:0]       slot_bogus;  // predicted end on its first half
  logic [1:0][15:0] rvc_in;
  logic [1:0][31:0] rvc_out;
  logic [1:0]       rvc_illegal;

  always_comb begin
    slot_first[0] = 2'd0;
    slot_is32[0]  = (w_data[0][1:0] == Rvc32Bit);
    slot_last[0]  = slot_is32[0] ? 2'd1 : 2'd0;
    slot_first[1] = slot_last[0] + 2'd1;
    slot_is32[1]  = (w_data[slot_first[1]][1:0] == Rvc32Bit);
    slot_last[1]  = slot_first[1] + {1'b0, slot_is32[1]};
    for (int unsigned s = 0; s < 2; s++) begin
      slot_bogus[s] = slot_is32[s] && w_last[slot_first[s]]
                      && taken_q[w_in_n[slot_first[s]] ? n_idx : h_idx];
    end
    // Slot 1 needs window halfwords 1..3 at most, so slot_last[1] never wraps.
    slot_valid[0] = w_valid[0] && (!slot_is32[0] || w_valid[1]) && !slot_bogus[0];
    slot_valid[1] = slot_valid[0] && w_valid[slot_first[1]]
                    && (!slot_is32[1] || ((slot_first[1] != 2'd3) && w_valid[slot_last[1]]))
                    && !slot_bogus[1];
    rvc_in[0] = w_data[0];
    rvc_in[1] = w_data[slot_first[1]];
  end

  for (genvar s = 0; s < 2; s++) begin : gen_rvc
    dl_core_rvc_expand u_rvc_expand (
      .instr_i  (rvc_in[s]),
      .instr_o  (rvc_out[s]),
      .illegal_o(rvc_illegal[s])
    );
  end

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      ptr_t first_blk;
      ptr_t last_blk;
      first_blk = w_in_n[slot_first[s]] ? n_idx : h_idx;
      last_blk = w_in_n[slot_last[s]] ? n_idx : h_idx;
      instr_o[s].valid = slot_valid[s];
      instr_o[s].pc = {block_q[first_blk], w_pos[slot_first[s]], 1'b0};
      instr_o[s].raw         = slot_is32[s] ? {w_data[slot_last[s]], w_data[slot_first[s]]}
                                            : {16'd0, w_data[slot_first[s]]};
      instr_o[s].compressed = !slot_is32[s];
      instr_o[s].instr = slot_is32[s] ? instr_o[s].raw : (rvc_illegal[s] ? 32'd0 : rvc_out[s]);
      instr_o[s].fetch_err = err_q[first_blk] || err_q[last_blk];
      instr_o[s].err_second = !err_q[first_blk] && err_q[last_blk];
      instr_o[s].pc_second = {block_q[last_blk], w_pos[slot_last[s]]};
      instr_o[s].pred_taken = w_last[slot_last[s]] && taken_q[last_blk];
      instr_o[s].pred_target = {target_q[last_blk], 1'b0};
      instr_o[s].ghr = ghr_q[last_blk];
    end
  end

  // The align refetch restarts at slot 0 and restores the history of its block.
  assign fix_valid_o = w_valid[0] && slot_bogus[0] && !hold_i;
  assign fix_pc_o    = {block_q[h_idx], h_pos};
  assign fix_ghr_o   = ghr_q[h_idx];
  assign fix_end_o   = {block_q[h_idx], end_q[h_idx]};

  // ---------------------------------------------------------------------------------------------
  // Consumption: the read-side state is computed from registers for each number of slots taken
  // (none, slot 0, slots 0 and 1); the offer issue_i (it comes late, from decode and pairing)
  // picks one, and the back end's stall (later still, from the scratchpad grant) selects
  // between that and taking nothing, each as a late select in front of the registers.
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    count_t                rd_pos;
    logic [1:0]            hw;
    logic                  fresh;
    logic [BufEntries-1:0] filled;
  } read_state_t;

  read_state_t [2:0] take_d;  // state after taking none, one or two slots
  logic        [2:0] take_adv0;  // and no block is freed
  logic        [2:0] take_adv1;  // and one block is freed
  read_state_t [1:0] state_d;  // 0: issue consumed, 1: nothing consumed (stall)
  read_state_t       state_next;
  logic        [1:0] adv0_d;  // no block freed, per stall outcome
  logic        [1:0] adv1_d;  // one block freed, per stall outcome

  for (genvar n = 0; n < 3; n++) begin : gen_take
    logic [2:0] consumed;  // halfwords consumed this cycle
    logic [1:0] advance;  // blocks freed this cycle
    logic [1:0] hw_d;
    logic       fresh_d;

    always_comb begin
      consumed = 3'd0;
      if (n >= 1) begin
        consumed = slot_is32[0] ? 3'd2 : 3'd1;
        if (n == 2) begin
          consumed = consumed + (slot_is32[1] ? 3'd2 : 3'd1);
        end
      end
    end

    always_comb begin
      advance = 2'd0;
      hw_d    = hw_q;
      fresh_d = fresh_q;
      if (consumed == 3'd0) begin
        // nothing consumed
      end else if (consumed < h_len) begin
        hw_d    = h_pos + consumed[1:0];
        fresh_d = 1'b0;
      end else if (consumed == h_len) begin
        advance = 2'd1;
        fresh_d = 1'b1;
      end else if (consumed < h_len + n_len) begin
        advance = 2'd1;
        hw_d    = start_q[n_idx] + 2'(consumed - h_len);
        fresh_d = 1'b0;
      end else begin
        advance = 2'd2;
        fresh_d = 1'b1;
      end
    end

    always_comb begin
      take_d[n].rd_pos = rd_pos_q + count_t'(advance);
      take_d[n].hw     = hw_d;
      take_d[n].fresh  = fresh_d;
      take_d[n].filled = filled_q;
      for (int unsigned i = 0; i < BufEntries; i++) begin
        if ((advance != 2'd0) && (ptr_t'(i) == h_idx)) begin
          take_d[n].filled[i] = 1'b0;
        end
        if ((advance == 2'd2) && (ptr_t'(i) == n_idx)) begin
          take_d[n].filled[i] = 1'b0;
        end
        if (fill && (ptr_t'(i) == rsp_ptr_q)) begin
          take_d[n].filled[i] = 1'b1;
        end
        if (alloc_local && (ptr_t'(i) == wr_ptr)) begin
          take_d[n].filled[i] = 1'b1;
        end
      end
      if (flush_i) begin
        take_d[n] = '{rd_pos: '0, hw: '0, fresh: 1'b1, filled: '0};
      end
      take_adv0[n] = (advance == 2'd0);
      take_adv1[n] = (advance == 2'd1);
    end
  end

  // The offer selects among the precomputed states; hold_i takes nothing.
  typedef struct packed {
    read_state_t state;
    logic        adv0;
    logic        adv1;
  } take_t;

  take_t [2:0] take_all;
  take_t       take_one_or_two;
  take_t       take_issue;

  for (genvar n = 0; n < 3; n++) begin : gen_take_all
    assign take_all[n] = '{state: take_d[n], adv0: take_adv0[n], adv1: take_adv1[n]};
  end

  dl_core_late_sel #(
    .T(take_t)
  ) u_take_two_sel (
    .sel_i (issue_i[1]),
    .one_i (take_all[2]),
    .zero_i(take_all[1]),
    .y_o   (take_one_or_two)
  );

  dl_core_late_sel #(
    .T(take_t)
  ) u_take_sel (
    .sel_i (issue_i[0] && !hold_i),
    .one_i (take_one_or_two),
    .zero_i(take_all[0]),
    .y_o   (take_issue)
  );

  assign state_d[0] = take_issue.state;
  assign state_d[1] = take_d[0];
  assign adv0_d     = {take_adv0[0], take_issue.adv0};
  assign adv1_d     = {take_adv1[0], take_issue.adv1};

  dl_core_late_sel #(
    .T(read_state_t)
  ) u_state_sel (
    .sel_i (issue_stall_i),
    .one_i (state_d[1]),
    .zero_i(state_d[0]),
    .y_o   (state_next)
  );

  // ---------------------------------------------------------------------------------------------
  // Allocation, for both outcomes of the fetch handshake: alloc_i allocates the next entry when
  // alloc_ready_i is high (an error block, alloc_local_i, also without it). The acceptance can
  // arrive late (it may depend on what the redundancy unit lets through to the L0), so the
  // allocation side is computed for both from registers and alloc_ready_i selects between them
  // as the last gate in front of the registers.
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [31:3]        block;
    logic [1:0]         first;
    logic [1:0]         last;
    logic               taken;
    logic [31:1]        target;
    logic [GhrBits-1:0] ghr;
  } desc_t;

  typedef struct packed {
    count_t                 wr_pos;
    desc_t [BufEntries-1:0] desc;
  } write_state_t;

  write_state_t [1:0] write_d;  // 0: nothing allocated but an error block, 1: alloc_i taken
  write_state_t       write_next;
  desc_t              alloc_desc;

  assign alloc_desc = '{
      block: alloc_pc_i[31:3],
      first: alloc_pc_i[2:1],
      last: alloc_end_i,
      taken: alloc_taken_i,
      target: alloc_target_i,
      ghr: alloc_ghr_i
    };

  for (genvar k = 0; k < 2; k++) begin : gen_alloc_outcome
    logic alloc;
    assign alloc = (k == 1) ? (alloc_i && !flush_i) : alloc_local;

    always_comb begin
      write_d[k].wr_pos = flush_i ? '0 : wr_pos_q + count_t'(alloc);
      for (int unsigned i = 0; i < BufEntries; i++) begin
        write_d[k].desc[i] = '{
          block: block_q[i],
          first: start_q[i],
          last: end_q[i],
          taken: taken_q[i],
          target: target_q[i],
          ghr: ghr_q[i]
        };
        if (alloc && (ptr_t'(i) == wr_ptr)) begin
          write_d[k].desc[i] = alloc_desc;
        end
      end
    end
  end

  dl_core_late_sel #(
    .T(write_state_t)
  ) u_write_sel (
    .sel_i (alloc_ready_i),
    .one_i (write_d[1]),
    .zero_i(write_d[0]),
    .y_o   (write_next)
  );

  // ---------------------------------------------------------------------------------------------
  // Space flag of the next cycle, for each outcome of the two late selects, from the count of
  // this cycle (registers): full when the count does not change and is BufEntries, or grows by
  // one to it; a freed block and an allocation cancel. The stall, then the acceptance, select
  // last, so that neither meets the positions' adders and the compare.
  // ---------------------------------------------------------------------------------------------

  logic            cnt_full;  // count == BufEntries
  logic            cnt_one_left;  // count == BufEntries - 1
  logic [1:0]      alloc_n;  // an entry is allocated, per acceptance outcome
  logic [1:0][1:0] space_if;  // [acceptance][stall]
  logic [1:0]      space_if_ready;  // per acceptance, after the stall's select
  logic            space_next;

  assign cnt_full     = (count == count_t'(BufEntries));
  assign cnt_one_left = (count == count_t'(BufEntries - 1));
  assign alloc_n      = {alloc_i && !flush_i, alloc_local};

  always_comb begin
    for (int unsigned a = 0; a < 2; a++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        space_if[a][k] = flush_i || !((adv0_d[k] && (alloc_n[a] ? cnt_one_left : cnt_full)) ||
                                      (adv1_d[k] && alloc_n[a] && cnt_full));
      end
    end
  end

  dl_core_late_sel #(
    .T(logic [1:0])
  ) u_space_stall_sel (
    .sel_i (issue_stall_i),
    .one_i ({space_if[1][1], space_if[0][1]}),
    .zero_i({space_if[1][0], space_if[0][0]}),
    .y_o   (space_if_ready)
  );

  dl_core_late_sel u_space_sel (
    .sel_i (alloc_ready_i),
    .one_i (space_if_ready[1]),
    .zero_i(space_if_ready[0]),
    .y_o   (space_next)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pos_q  <= '0;
      wr_pos_q  <= '0;
      space_q   <= 1'b1;
      rsp_ptr_q <= '0;
      hw_q      <= '0;
      fresh_q   <= 1'b1;
      filled_q  <= '0;
    end else begin
      rd_pos_q <= state_next.rd_pos;
      hw_q     <= state_next.hw;
      fresh_q  <= state_next.fresh;
      filled_q <= state_next.filled;
      wr_pos_q <= write_next.wr_pos;
      space_q  <= space_next;
      if (flush_i) begin
        rsp_ptr_q <= '0;
      end else begin
        rsp_ptr_q <= rsp_ptr_q + ptr_t'(fill);
      end
    end
  end

  // Block contents: the description at allocation, the data at the response.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < BufEntries; i++) begin
      block_q[i]  <= write_next.desc[i].block;
      start_q[i]  <= write_next.desc[i].first;
      end_q[i]    <= write_next.desc[i].last;
      taken_q[i]  <= write_next.desc[i].taken;
      target_q[i] <= write_next.desc[i].target;
      ghr_q[i]    <= write_next.desc[i].ghr;
      if (fill && (ptr_t'(i) == rsp_ptr_q)) begin
        data_q[i] <= rsp_err_i ? '0 : rsp_data_i;
        err_q[i]  <= rsp_err_i;
      end else if (alloc_local && (ptr_t'(i) == wr_ptr)) begin
        data_q[i] <= '0;
        err_q[i]  <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[1] |-> issue_i[0]);
  a_issue_valid0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i[0] && !hold_i |-> instr_o[0].valid);
  a_issue_valid1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i[1] && !hold_i |-> instr_o[1].valid);
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) instr_o[1].valid |-> instr_o[0].valid);
  // FIFO: no allocation when full, no fill of an entry that is free or already filled.
  a_no_alloc_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> space_o);
  // The precomputed space flag is the compare of the next positions.
  a_space_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_next == (count_t'(write_next.wr_pos - state_next.rd_pos) != count_t'(BufEntries)));
  a_space_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_q == (count != count_t'(BufEntries)));
  a_local_alloc_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_local_i |-> alloc_i);
  a_fill_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill && !flush_i |-> (count != '0) && !filled_q[rsp_ptr_q]);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= count_t'(BufEntries));
  a_head_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count != '0) && !fresh_q |-> (hw_q >= start_q[h_idx]) && (hw_q <= end_q[h_idx]));
`endif

endmodule
