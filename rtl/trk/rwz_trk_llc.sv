// Later LLC data ops of the tracker entries and their joins to the data unit.
module rwz_trk_llc
  import rwz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STARTS AT S4
    // Start 0 is a lookup that activates, 1 its victim's BI, 2 a sweep BI.
    input logic     [2:0] start_valid,
    input trk_idx_t [2:0] start_entry,
    input logic           start_later,      // lookup holds a place for a later op
    input logic           start_fill,       // its later op is the fill
    input logic           start_merge,      // bypass write piece that hit
    input logic           start_need_data,
    input logic     [2:1] start_bi_keep,    // BI that hit, per BI start

    // ANSWERS
    input trk_vec_t       snoop_end,    // all answers in, or a BI with nothing to snoop
    input trk_vec_t       snoop_data,   // answer data in the line-data slot
    input trk_vec_t       snoop_dirty,
    input logic     [1:0] kept_valid,
    input wb_kept_t [1:0] kept,

    // DATA UNIT
    output logic                           join_valid,
    output llc_data_join_t                 join_op,
    input  logic           [SUBARRAYS-1:0] rd_done_valid,
    input  llc_data_done_t [SUBARRAYS-1:0] rd_done,
    input  logic           [SUBARRAYS-1:0] wr_done_valid,
    input  llc_data_done_t [SUBARRAYS-1:0] wr_done,

    // ENTRY STATE
    input  trk_vec_t freed_entries,
    output trk_vec_t later_busy,     // later op queued, placed or running
    output trk_vec_t join_pending,
    output trk_vec_t owner_hit,      // request that snoops an owner on a hit
    output trk_vec_t read_join_now,  // answer without data, read from the way instead of memory
    output trk_vec_t later_done      // later op finished this cycle
);

  trk_vec_t later_q;
  trk_vec_t pend_q;
  trk_vec_t owner_q;
  trk_vec_t keep_q;  // BI whose dirty data goes into the way
  trk_vec_t need_q;
  trk_vec_t kept_q;
  wb_slot_t slot_q[TRK_ENTRIES];
  llc_join_e kind_q[TRK_ENTRIES];

  trk_vec_t [2:0] start_onehot;
  trk_vec_t [1:0] kept_onehot;
  trk_vec_t join_ready;
  trk_vec_t join_pick;
  trk_vec_t decide_write;
  trk_vec_t decide_read;
  trk_vec_t decide_cancel;
  trk_vec_t cancel_sent;

  logic join_valid_q;
  llc_data_join_t join_q;

  function automatic trk_vec_t onehot(input logic valid, input trk_idx_t entry);
    return valid ? (trk_vec_t'(1) << entry) : trk_vec_t'('0);
  endfunction

  function automatic trk_vec_t lowest_entry(input trk_vec_t candidates);
    trk_vec_t pick;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      pick[i] = candidates[i] && ((candidates & ((trk_vec_t'(1) << i) - trk_vec_t'(1))) == '0);
    end
    return pick;
  endfunction

  // EVENTS
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      start_onehot[s] = onehot(start_valid[s], start_entry[s]);
    end
    for (int k = 0; k < 2; k++) begin
      kept_onehot[k] = onehot(kept_valid[k], kept[k].entry);
    end
  end

  // DONES FROM THE DATA UNIT
  // A merge reports on the read bus, as the line is read before it is written. Ops pushed by a
  // lookup at S4 come from the pool and are never an entry's later op.
  always_comb begin
    later_done = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (rd_done_valid[sub] && !rd_done[sub].pool
          && ((rd_done[sub].kind == LLC_OP_HIT_READ) || (rd_done[sub].kind == LLC_OP_MERGE))) begin
        later_done |= trk_vec_t'(1) << rd_done[sub].entry;
      end
      if (wr_done_valid[sub] && !wr_done[sub].pool
          && ((wr_done[sub].kind == LLC_OP_WRITE) || (wr_done[sub].kind == LLC_OP_FILL)
              || (wr_done[sub].kind == LLC_OP_MERGE))) begin
        later_done |= trk_vec_t'(1) << wr_done[sub].entry;
      end
    end
    later_done &= later_q;
  end

  // DECISION AT THE END OF THE SNOOP
  // Dirty data is written into the way once its kept slot is known. Without data, a request that
  // needs the line reads it from the way. Otherwise the place is given back.
  assign decide_write  = snoop_end & later_q & (owner_q | keep_q) & snoop_dirty;
  assign decide_read   = snoop_end & later_q & owner_q & need_q & ~snoop_dirty & ~snoop_data;
  assign decide_cancel = snoop_end & later_q & (owner_q | keep_q) & ~decide_write & ~decide_read;

  assign read_join_now = decide_read;

  // JOIN PICK
  // One join a cycle from a register. A write or merge waits for its kept slot.
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      join_ready[i] = pend_q[i] && (((kind_q[i] != LLC_JOIN_WRITE) && (kind_q[i] != LLC_JOIN_MERGE))
                                    || kept_q[i]);
    end
  end

  assign join_pick = lowest_entry(join_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= join_ready != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (join_ready != '0) begin
      join_q.entry <= '0;
      join_q.kind  <= LLC_JOIN_CANCEL;
      join_q.slot  <= '0;
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (join_pick[i]) begin
          join_q.entry <= TRK_W'(i);
          join_q.kind  <= kind_q[i];
          join_q.slot  <= slot_q[i];
        end
      end
    end
  end

  // A cancel ends the later op once the data unit has it, so the entry never frees ahead of it.
  assign cancel_sent = onehot(join_valid_q && (join_q.kind == LLC_JOIN_CANCEL), join_q.entry);

  assign join_valid = join_valid_q;
  assign join_op = join_q;

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      later_q <= '0;
      pend_q  <= '0;
      owner_q <= '0;
      keep_q  <= '0;
      need_q  <= '0;
      kept_q  <= '0;
    end else begin
      for (int i = 0; i < TRK_ENTRIES; i++) begin
        if (start_onehot[0][i]) begin
          later_q[i] <= start_later;
          pend_q[i]  <= start_later && start_merge;
          owner_q[i] <= start_later && !start_fill && !start_merge;
          keep_q[i]  <= 1'b0;
          need_q[i]  <= start_need_data;
          kept_q[i]  <= 1'b0;
        end else if (start_onehot[1][i] || start_onehot[2][i]) begin
          later_q[i] <= start_onehot[1][i] ? start_bi_keep[1] : start_bi_keep[2];
          pend_q[i]  <= 1'b0;
          owner_q[i] <= 1'b0;
          keep_q[i]  <= start_onehot[1][i] ? start_bi_keep[1] : start_bi_keep[2];
          need_q[i]  <= 1'b0;
          kept_q[i]  <= 1'b0;
        end else if (freed_entries[i]) begin
          later_q[i] <= 1'b0;
          pend_q[i]  <= 1'b0;
          owner_q[i] <= 1'b0;
          keep_q[i]  <= 1'b0;
          kept_q[i]  <= 1'b0;
        end else begin
          if (later_done[i] || cancel_sent[i]) begin
            later_q[i] <= 1'b0;
          end
          if (decide_write[i] || decide_read[i] || decide_cancel[i]) begin
            pend_q[i] <= 1'b1;
          end else if (join_pick[i]) begin
            pend_q[i] <= 1'b0;
          end
          if (kept_onehot[0][i] || kept_onehot[1][i]) begin
            kept_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (start_onehot[0][i] && start_merge) begin
        kind_q[i] <= LLC_JOIN_MERGE;
      end else if (decide_write[i]) begin
        kind_q[i] <= LLC_JOIN_WRITE;
      end else if (decide_read[i]) begin
        kind_q[i] <= LLC_JOIN_READ;
      end else if (decide_cancel[i]) begin
        kind_q[i] <= LLC_JOIN_CANCEL;
      end
      if (kept_onehot[0][i]) begin
        slot_q[i] <= kept[0].slot;
      end else if (kept_onehot[1][i]) begin
        slot_q[i] <= kept[1].slot;
      end
    end
  end

  assign later_busy   = later_q;
  assign join_pending = pend_q;
  assign owner_hit    = owner_q;

endmodule
