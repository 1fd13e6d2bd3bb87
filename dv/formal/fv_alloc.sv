// Formal harness of the allocator with one watched slot

// The helper invariants come in five groups, each proved on its own with
// only the groups before it assumed (layout, then divider and operations,
// then prefetch, then the watched bit in flight). The slot rule and the
// invariant on the slot's holders are then proved with all five assumed, in
// four runs selected by FV_ALLOC_SLOT_PART. This keeps every solver query
// small, and no proof leans on a fact of the same cycle that leans on it.
`ifdef FV_ALLOC_LAYOUT
`define FV_ALLOC_GROUP
`define FV_LAYOUT assert
`define FV_DIVIDE if (1'b0) assume
`define FV_OPS if (1'b0) assume
`define FV_PREFETCH if (1'b0) assume
`define FV_BIT if (1'b0) assume
`elsif FV_ALLOC_DIVIDE
`define FV_ALLOC_GROUP
`define FV_LAYOUT assume
`define FV_DIVIDE assert
`define FV_OPS if (1'b0) assume
`define FV_PREFETCH if (1'b0) assume
`define FV_BIT if (1'b0) assume
`elsif FV_ALLOC_OPS
`define FV_ALLOC_GROUP
`define FV_LAYOUT assume
`define FV_DIVIDE if (1'b0) assume
`define FV_OPS assert
`define FV_PREFETCH if (1'b0) assume
`define FV_BIT if (1'b0) assume
`elsif FV_ALLOC_PREFETCH
`define FV_ALLOC_GROUP
`define FV_LAYOUT assume
`define FV_DIVIDE if (1'b0) assume
`define FV_OPS assume
`define FV_PREFETCH assert
`define FV_BIT if (1'b0) assume
`elsif FV_ALLOC_BIT
`define FV_ALLOC_GROUP
`define FV_LAYOUT assume
`define FV_DIVIDE if (1'b0) assume
`define FV_OPS assume
`define FV_PREFETCH assume
`define FV_BIT assert
`else
`define FV_LAYOUT assume
`define FV_DIVIDE assume
`define FV_OPS assume
`define FV_PREFETCH assume
`define FV_BIT assume
`endif

module fv_alloc
  import mtc_pkg::*;
#(
  // The proofs run at a reduced prefetch depth, because at the shipped 32
  // entries the slot rule took up to 1,300 s a run
  parameter int unsigned PrefetchDepth = 4
) (
  input logic               clk_i,
  input logic               rst_ni,
  input mtc_cfg_t           cfg_i,
  input alloc_req_t         req_i,
  input alloc_free_t        free_i,
  input alloc_cmd_t         cmd_i,
  input near_rsp_t          near_rsp_i,
  input logic [ClassW-1:0]  watch_class_i,
  input logic [SectorW-1:0] watch_slot_i,
  input logic               watch_bit_i
);
  localparam int unsigned LineAddrW = NearAddrW - 6;
  localparam int unsigned Ops = 4;
  localparam logic [NearTagW-1:0] TagRefill = 6'h10;
  localparam logic [NearTagW-1:0] TagRing = 6'h20;
  localparam logic [NearTagW-1:0] TagSave = 6'h30;

  logic                   req_ready;
  alloc_rsp_t             rsp;
  logic                   free_ready;
  logic                   frame_avail;
  logic                   frame_freed;
  logic                   slot_freed;
  logic [     ClassW-1:0] slot_freed_class;
  logic [FrameCountW-1:0] free_frames;
  alloc_cmd_done_t        cmd_done;
  near_req_t              near_req;
  err_report_t            err;

  mtc_alloc #(
    .PrefetchDepth(PrefetchDepth)
  ) u_alloc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .req_i        (req_i),
    .req_ready_o  (req_ready),
    .rsp_o        (rsp),
    .free_i       (free_i),
    .free_ready_o (free_ready),
    .frame_avail_o(frame_avail),
    .frame_freed_o(frame_freed),
    .slot_freed_o(slot_freed),
    .slot_freed_class_o(slot_freed_class),
    .free_frames_o(free_frames),
    .cmd_i        (cmd_i),
    .cmd_done_o   (cmd_done),
    .near_req_o   (near_req),
    .near_rsp_i   (near_rsp_i),
    .err_o        (err)
  );

  logic past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  // Reset in the first cycle only
  always_comb if (!past_valid_q) assume (!rst_ni);
  always_comb if (past_valid_q) assume (rst_ni);

  // Fixed configuration and watched slot
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      assume (cfg_i == $past(cfg_i));
      assume (watch_class_i == $past(watch_class_i));
      assume (watch_slot_i == $past(watch_slot_i));
    end
  end

  // Only the watched class has slots, so the bitmaps of the other classes
  // stay empty and their operations all end on a range error
  always_comb begin
    if (watch_class_i != '0) assume (cfg_i.frame_count == '0);
    for (int size_class = 1; size_class < NumClasses; size_class++) begin
      if (ClassW'(size_class) != watch_class_i) assume (cfg_i.class_slot_count[size_class] == '0);
    end
  end

  // Where the watched slot lives: its bitmap bit and its freed location. The
  // products by a class are written as shifts and adds, which the solver
  // takes far more easily than a multiplier.
  function automatic logic [31:0] times_class(input logic [31:0] value, input logic [ClassW-1:0] size);
    return (size[0] ? value : '0) + (size[1] ? value << 1 : '0) + (size[2] ? value << 2 : '0);
  endfunction

  logic [LineAddrW-1:0] bitmap_line;
  logic [LineAddrW-1:0] watch_line;
  logic [SectorW-1:0]   watch_location;

  always_comb begin
    bitmap_line = cfg_i.bitmap_base[NearAddrW-1:6];
    for (int size_class = 0; size_class < NumClasses; size_class++) begin
      logic [SectorCountW-1:0] slots;
      slots = (size_class == 0) ? SectorCountW'(cfg_i.frame_count)
                                : cfg_i.class_slot_count[size_class];
      if (ClassW'(size_class) < watch_class_i) begin
        bitmap_line = bitmap_line + LineAddrW'(slots[SectorCountW-1:9]) + LineAddrW'(|slots[8:0]);
      end
    end
  end

  assign watch_line = bitmap_line + LineAddrW'(watch_slot_i[SectorW-1:9]);
  assign watch_location = (watch_class_i == '0) ? watch_slot_i
                        : cfg_i.class_sector_base[watch_class_i] + times_class(watch_slot_i, watch_class_i);

  // Hand-outs of the watched slot and frees of it
  logic handout;
  logic freed;
  logic held_q;

  assign handout = rsp.valid && rsp.ok && rsp.size_class == watch_class_i && rsp.index == watch_slot_i;
  assign freed   = free_i.valid && free_ready && free_i.size_class == watch_class_i
                && free_i.location == watch_location;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (handout) held_q <= 1'b1;
    else if (freed) held_q <= 1'b0;
  end

  // Clients: requests and frees held until taken, the watched slot freed only
  // by its holder, one command at a time
  logic cmd_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_busy_q <= 1'b0;
    else if (cmd_i.valid) cmd_busy_q <= 1'b1;
    else if (cmd_done.valid) cmd_busy_q <= 1'b0;
  end

  always_comb begin
    if (free_i.valid && free_i.size_class == watch_class_i && free_i.location == watch_location) begin
      assume (held_q);
    end
    if (cmd_busy_q) assume (!cmd_i.valid);
  end

  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(req_i.valid && !req_ready)) assume (req_i == $past(req_i));
      if ($past(free_i.valid && !free_ready)) assume (free_i == $past(free_i));
    end
  end

  // Near memory. AW and W are taken together, every response answers a
  // request of its own tag, and R and B wait for the ready that reset drops.
  logic                 ar_take;
  logic                 aw_take;
  logic [NearTagW-1:0]  ar_tag;
  logic [NearTagW-1:0]  aw_tag;
  logic [NearTagW-1:0]  r_tag;
  logic [NearTagW-1:0]  b_tag;
  logic [LineAddrW-1:0] aw_line;

  assign ar_take = near_req.ar_valid && near_rsp_i.ar_ready;
  assign aw_take = near_req.aw_valid && near_rsp_i.aw_ready;
  assign ar_tag  = near_req.ar.id[NearTagW-1:0];
  assign aw_tag  = near_req.aw.id[NearTagW-1:0];
  assign r_tag   = near_rsp_i.r.id[NearTagW-1:0];
  assign b_tag   = near_rsp_i.b.id[NearTagW-1:0];
  assign aw_line = near_req.aw.addr[NearAddrW-1:6];

  logic [Ops-1:0] bitmap_read_q;
  logic [Ops-1:0] watched_read_q;
  logic [Ops-1:0] bitmap_write_q;
  logic           refill_read_q;
  logic [1:0]     save_reads_q;
  logic [1:0]     save_writes_q;
  logic [3:0]     ring_writes_q;

  always_comb begin
    assume (near_rsp_i.w_ready == near_rsp_i.aw_ready);
    if (near_rsp_i.aw_ready) assume (near_req.aw_valid && near_req.w_valid);
    if (near_rsp_i.r_valid) begin
      assume (near_req.r_ready && near_rsp_i.r.last);
      assume ((r_tag < NearTagW'(Ops) && bitmap_read_q[r_tag[1:0]])
              || (r_tag == TagRefill && refill_read_q)
              || (r_tag == TagSave && save_reads_q != '0));
    end
    if (near_rsp_i.b_valid) begin
      assume (near_req.b_ready);
      assume ((b_tag < NearTagW'(Ops) && bitmap_write_q[b_tag[1:0]])
              || (b_tag == TagRing && ring_writes_q != '0)
              || (b_tag == TagSave && save_writes_q != '0));
    end

    // The rings and the save area lie outside the bitmap
    if (aw_take && aw_tag >= NearTagW'(Ops)) assume (aw_line != watch_line);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bitmap_read_q  <= '0;
      watched_read_q <= '0;
      bitmap_write_q <= '0;
      refill_read_q  <= 1'b0;
      save_reads_q   <= '0;
      save_writes_q  <= '0;
      ring_writes_q  <= '0;
    end else begin
      if (near_rsp_i.r_valid) begin
        if (r_tag < NearTagW'(Ops)) bitmap_read_q[r_tag[1:0]] <= 1'b0;
        if (r_tag == TagRefill) refill_read_q <= 1'b0;
      end
      if (ar_take) begin
        if (ar_tag < NearTagW'(Ops)) begin
          bitmap_read_q[ar_tag[1:0]]  <= 1'b1;
          watched_read_q[ar_tag[1:0]] <= near_req.ar.addr[NearAddrW-1:6] == watch_line;
        end
        if (ar_tag == TagRefill) refill_read_q <= 1'b1;
      end
      save_reads_q <= save_reads_q + 2'(ar_take && ar_tag == TagSave)
                    - 2'(near_rsp_i.r_valid && r_tag == TagSave);

      if (near_rsp_i.b_valid && b_tag < NearTagW'(Ops)) bitmap_write_q[b_tag[1:0]] <= 1'b0;
      if (aw_take && aw_tag < NearTagW'(Ops)) bitmap_write_q[aw_tag[1:0]] <= 1'b1;
      ring_writes_q <= ring_writes_q + 4'(aw_take && aw_tag == TagRing)
                     - 4'(near_rsp_i.b_valid && b_tag == TagRing);
      save_writes_q <= save_writes_q + 2'(aw_take && aw_tag == TagSave)
                     - 2'(near_rsp_i.b_valid && b_tag == TagSave);
    end
  end

  // The watched bitmap bit. Its start value is free, every bitmap write of
  // its byte sets it, and every read of its line returns it.
  logic watch_bit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_bit_q <= watch_bit_i;
    end else if (aw_take && aw_tag < NearTagW'(Ops) && aw_line == watch_line
                 && near_req.w.strb[watch_slot_i[8:3]]) begin
      watch_bit_q <= near_req.w.data[watch_slot_i[8:0]];
    end
  end

  always_comb begin
    if (near_rsp_i.r_valid && r_tag < NearTagW'(Ops) && watched_read_q[r_tag[1:0]]) begin
      assume (near_rsp_i.r.data[watch_slot_i[8:0]] == watch_bit_q);
    end
  end

`ifndef FV_ALLOC_GROUP
  // Parts of the holder invariant below, each set when it is broken. The
  // slot rule itself falls in the part of holders outside the prefetch.
  localparam int unsigned PartPrefetchTwice = 0;
  localparam int unsigned PartPrefetchShared = 1;
  localparam int unsigned PartOthersShared = 2;
  localparam int unsigned PartBitClear = 3;
  localparam int unsigned SlotParts = 4;
`ifdef FV_ALLOC_SLOT_PART
  localparam int unsigned SlotPart = `FV_ALLOC_SLOT_PART;
`else
  localparam int unsigned SlotPart = SlotParts;
`endif

  // A slot is handed out at most once until its holder frees it
  always_comb begin
    if (rst_ni && SlotPart inside {PartOthersShared, SlotParts}) assert (!(handout && held_q));
  end
`endif

  // ---------------------------------------------------------------------------
  // Helper invariants for the induction
  // ---------------------------------------------------------------------------
  localparam int unsigned PtrW = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountW = PtrW + 1;
  localparam int unsigned LevelW = PrefetchCountW + 1;
  localparam int unsigned RefillEntries = (PrefetchDepth / 2 < 16) ? PrefetchDepth / 2 : 16;
  localparam int unsigned SettleCycles = 15;
  localparam logic [2:0] StFree = 3'd0;
  localparam logic [2:0] StNeedRead = 3'd1;
  localparam logic [2:0] StReading = 3'd2;
  localparam logic [2:0] StNeedWrite = 3'd3;
  localparam logic [2:0] StWriting = 3'd4;
  localparam logic [2:0] StDone = 3'd5;
  localparam logic [1:0] KindRefill = 2'd0;
  localparam logic [1:0] KindFree = 2'd1;
  localparam logic [1:0] KindDrain = 2'd2;

  // Layout terms settle in a fixed number of cycles after reset
  logic [4:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_q <= '0;
    else if (age_q != 5'd31) age_q <= age_q + 1'b1;
  end

  logic [NumClasses-1:0][SectorCountW-1:0] cfg_slots;
  logic [NumClasses-1:0][LineAddrW-1:0]    cfg_bitmap_lines;
  logic [NumClasses-1:0][LineAddrW-1:0]    cfg_ring_lines;
  logic [NumClasses-1:0][LineAddrW-1:0]    cfg_bitmap_line;
  logic [NumClasses-1:0][LineAddrW-1:0]    cfg_ring_line;

  always_comb begin
    for (int size_class = 0; size_class < NumClasses; size_class++) begin
      cfg_slots[size_class] = (size_class == 0) ? SectorCountW'(cfg_i.frame_count)
                                                : cfg_i.class_slot_count[size_class];
      cfg_bitmap_lines[size_class] = LineAddrW'(cfg_slots[size_class][SectorCountW-1:9])
                                   + LineAddrW'(|cfg_slots[size_class][8:0]);
      cfg_ring_lines[size_class] = LineAddrW'(cfg_slots[size_class][SectorCountW-1:4])
                                 + LineAddrW'(|cfg_slots[size_class][3:0]);
    end
    cfg_bitmap_line[0] = cfg_i.bitmap_base[NearAddrW-1:6];
    cfg_ring_line[0]   = cfg_i.ring_base[NearAddrW-1:6] + LineAddrW'(2);
    for (int size_class = 1; size_class < NumClasses; size_class++) begin
      cfg_bitmap_line[size_class] = cfg_bitmap_line[size_class-1] + cfg_bitmap_lines[size_class-1];
      cfg_ring_line[size_class]   = cfg_ring_line[size_class-1] + cfg_ring_lines[size_class-1];
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (age_q >= 5'd1) begin
        `FV_LAYOUT (u_alloc.u_layout.slots_q == cfg_slots);
        `FV_LAYOUT (u_alloc.u_layout.bitmap_base_q == cfg_i.bitmap_base[NearAddrW-1:6]);
        `FV_LAYOUT (u_alloc.u_layout.ring_base_q == cfg_i.ring_base[NearAddrW-1:6]);
      end
      if (age_q >= 5'd2) begin
        `FV_LAYOUT (u_alloc.u_layout.bitmap_lines_q == cfg_bitmap_lines);
        `FV_LAYOUT (u_alloc.u_layout.ring_lines_q == cfg_ring_lines);
      end
      for (int size_class = 0; size_class < NumClasses; size_class++) begin
        if (age_q >= 5'(size_class + 3)) begin
          `FV_LAYOUT (u_alloc.u_layout.bitmap_line_q[size_class] == cfg_bitmap_line[size_class]);
          `FV_LAYOUT (u_alloc.u_layout.ring_line_q[size_class] == cfg_ring_line[size_class]);
        end
      end
      `FV_LAYOUT (32'(u_alloc.u_layout.settle_q) <= 32'(age_q));
      `FV_LAYOUT (u_alloc.u_layout.settle_q <= 4'(SettleCycles));
      `FV_LAYOUT (bitmap_line == cfg_bitmap_line[watch_class_i]);
    end
  end

  // Nothing moves before the layout is ready
  always_comb begin
    if (rst_ni && age_q < 5'd15) begin
      `FV_LAYOUT (!u_alloc.u_stage.valid_q && u_alloc.u_bitmap.count_q == '0);
      `FV_LAYOUT (u_alloc.u_bitmap.waiting_q == '0);
      `FV_LAYOUT (u_alloc.u_divide.valid_q == '0 && u_alloc.u_divide.u_intake.count_q == '0);
      `FV_LAYOUT (u_alloc.u_prefetch.count_q == '0 && !u_alloc.u_answer.valid_q && !rsp.valid && !held_q);
      `FV_LAYOUT (u_alloc.u_refill.state_q == 3'd0);
    end
  end

  // Prefetch: valid entries run from the read pointer, only the watched class
  // holds any, and the stock flags follow the counts
  logic [ClassW-1:0] watch_class;
  assign watch_class = watch_class_i;

  always_comb begin
    if (rst_ni) begin
      for (int size_class = 0; size_class < NumClasses; size_class++) begin
        `FV_PREFETCH (u_alloc.u_prefetch.count_q[size_class] <= PrefetchCountW'(PrefetchDepth));
        `FV_PREFETCH (u_alloc.u_prefetch.write_q[size_class]
                == u_alloc.u_prefetch.read_q[size_class] + PtrW'(u_alloc.u_prefetch.count_q[size_class]));
        `FV_PREFETCH (u_alloc.u_classes.stock_q[size_class] == (u_alloc.u_prefetch.count_q[size_class] != '0));
        if (ClassW'(size_class) != watch_class) begin
          `FV_PREFETCH (u_alloc.u_prefetch.count_q[size_class] == '0);
        end
        for (int entry = 0; entry < PrefetchDepth; entry++) begin
          logic [PtrW-1:0] distance;
          distance = PtrW'(entry) - u_alloc.u_prefetch.read_q[size_class];
          `FV_PREFETCH (u_alloc.u_prefetch.valid_q[size_class][entry]
                  == (PrefetchCountW'(distance) < u_alloc.u_prefetch.count_q[size_class]));
        end
      end
    end
  end

  // Bitmap operations: positions, answers and states
  logic [Ops-1:0][1:0] op_age;
  logic [Ops-1:0]      op_held;
  logic [Ops-1:0]      op_answered;
  logic [Ops-1:0][2:0] op_state;
  logic [Ops-1:0]      op_watched;
  logic [Ops-1:0]      op_in_byte;
  logic [Ops-1:0]      op_active;
  logic [2:0]          answered_count;

  assign answered_count = u_alloc.u_bitmap.count_q - u_alloc.u_bitmap.waiting_q;

  always_comb begin
    for (int op = 0; op < Ops; op++) begin
      op_age[op]      = 2'(op) - u_alloc.u_bitmap.head_q;
      op_held[op]     = 3'(op_age[op]) < u_alloc.u_bitmap.count_q;
      op_answered[op] = 3'(op_age[op]) < answered_count;
      op_state[op]    = 3'(u_alloc.u_bitmap.state_q[op]);
      op_watched[op]  = u_alloc.u_bitmap.class_q[op] == watch_class_i
                     && u_alloc.u_bitmap.index_q[op] == watch_slot_i;
      op_in_byte[op]  = u_alloc.u_bitmap.index_q[op][SectorW-1:3] == watch_slot_i[SectorW-1:3];
      op_active[op]   = op_state[op] inside {StNeedRead, StReading, StNeedWrite, StWriting};
    end
  end

  always_comb begin
    if (rst_ni) begin
      `FV_OPS (u_alloc.u_bitmap.count_q <= 3'(Ops));
      `FV_OPS (u_alloc.u_bitmap.waiting_q <= u_alloc.u_bitmap.count_q);
      `FV_OPS (u_alloc.u_bitmap.tail_q == u_alloc.u_bitmap.head_q + 2'(u_alloc.u_bitmap.count_q));
      `FV_OPS (u_alloc.u_bitmap.answer_q == u_alloc.u_bitmap.head_q + 2'(answered_count));
      for (int op = 0; op < Ops; op++) begin
        `FV_OPS (op_state[op] <= StDone);
        `FV_OPS (op_held[op] == (op_state[op] != StFree));
        if (op_held[op]) begin
          `FV_OPS (u_alloc.u_bitmap.answered_q[op] == op_answered[op]);
          if (op_answered[op]) `FV_OPS (op_state[op] inside {StNeedWrite, StWriting, StDone});
        end
        if (op_state[op] != StFree && u_alloc.u_bitmap.error_q[op] == ErrNone) begin
          `FV_PREFETCH (u_alloc.u_bitmap.class_q[op] == watch_class_i);
        end
        if (op_active[op]) begin
          `FV_OPS (u_alloc.u_bitmap.error_q[op] == ErrNone);
          `FV_OPS (u_alloc.u_bitmap.line_q[op]
                  == cfg_bitmap_line[u_alloc.u_bitmap.class_q[op]]
                     + LineAddrW'(u_alloc.u_bitmap.index_q[op][SectorW-1:9]));
        end
        if (op_state[op] != StFree && u_alloc.u_bitmap.keep_q[op]) begin
          `FV_OPS (!u_alloc.u_bitmap.alloc_q[op] && !u_alloc.u_bitmap.drain_q[op]);
          `FV_OPS (!(op_state[op] inside {StNeedWrite, StWriting}));
        end
        if (op_state[op] != StFree && u_alloc.u_bitmap.alloc_q[op]) begin
          `FV_OPS (!u_alloc.u_bitmap.drain_q[op]);
        end
        // Same-line order: a younger operation touches the line only once
        // every older one on it is done
        for (int other = 0; other < Ops; other++) begin
          if (other != op && op_held[other] && op_age[other] < op_age[op]
              && u_alloc.u_bitmap.line_q[other] == u_alloc.u_bitmap.line_q[op]
              && op_state[op] inside {StReading, StNeedWrite, StWriting}) begin
            `FV_OPS (op_state[other] == StDone);
          end
        end
      end
    end
  end

  // Near port against the operations: reads and writes in the port register
  // or at the memory belong to an operation in the matching state
  logic           ar_bitmap;
  logic           aw_bitmap;
  logic [1:0]     ar_op;
  logic [1:0]     aw_op;
  logic [39:0]    w_head;

  assign ar_bitmap = u_alloc.u_port.ar_valid_q && u_alloc.u_port.ar_q.id[NearTagW-1:2] == '0;
  assign aw_bitmap = u_alloc.u_port.aw_valid_q && u_alloc.u_port.aw_q.id[NearTagW-1:2] == '0;
  assign ar_op     = u_alloc.u_port.ar_q.id[1:0];
  assign aw_op     = u_alloc.u_port.aw_q.id[1:0];
  assign w_head    = u_alloc.u_port.u_w.storage_q[u_alloc.u_port.u_w.read_ptr_q];

  always_comb begin
    if (rst_ni) begin
      `FV_OPS (u_alloc.u_port.u_w.count_q == 3'(u_alloc.u_port.aw_valid_q));
      `FV_OPS (u_alloc.u_port.u_w.write_ptr_q
              == u_alloc.u_port.u_w.read_ptr_q + 2'(u_alloc.u_port.aw_valid_q));
      if (u_alloc.u_port.ar_valid_q) begin
        `FV_OPS (ar_bitmap || u_alloc.u_port.ar_q.id[NearTagW-1:0] inside {TagRefill, TagSave});
      end
      if (u_alloc.u_port.aw_valid_q) begin
        `FV_OPS (aw_bitmap || u_alloc.u_port.aw_q.id[NearTagW-1:0] inside {TagRing, TagSave});
        `FV_OPS ((w_head[39:38] == 2'd0) == aw_bitmap);
      end
      if (ar_bitmap) begin
        `FV_OPS (near_req.ar.addr[NearAddrW-1:6] == u_alloc.u_bitmap.line_q[ar_op]);
        `FV_OPS (!bitmap_read_q[ar_op]);
      end
      if (aw_bitmap) begin
        `FV_OPS (aw_line == u_alloc.u_bitmap.line_q[aw_op]);
        `FV_OPS (!bitmap_write_q[aw_op]);
        `FV_OPS (w_head[13:6] == u_alloc.u_bitmap.byte_q[aw_op]);
        `FV_OPS (w_head[5:0] == u_alloc.u_bitmap.index_q[aw_op][8:3]);
      end
      for (int op = 0; op < Ops; op++) begin
        `FV_OPS ((op_state[op] == StReading)
                == (bitmap_read_q[op] || (ar_bitmap && ar_op == 2'(op))));
        `FV_OPS ((op_state[op] == StWriting)
                == (bitmap_write_q[op] || (aw_bitmap && aw_op == 2'(op))));
        if (bitmap_read_q[op]) begin
          `FV_OPS (watched_read_q[op] == (u_alloc.u_bitmap.line_q[op] == watch_line));
        end
      end
    end
  end

  // The watched bit as the memory will hold it once the write in flight on
  // its byte has landed. Writes of other slots in the byte carry the bit as
  // they read it.
  logic [Ops-1:0] op_write_due;
  logic           own_write_due;
  logic           pending_bit;
  logic           future_bit;

  always_comb begin
    own_write_due = 1'b0;
    pending_bit   = 1'b0;
    for (int op = 0; op < Ops; op++) begin
      op_write_due[op] = op_in_byte[op]
                      && (op_state[op] == StNeedWrite
                          || (op_state[op] == StWriting && !bitmap_write_q[op]));
      if (op_write_due[op] && op_watched[op]) begin
        own_write_due = 1'b1;
        pending_bit   = u_alloc.u_bitmap.alloc_q[op];
      end
    end
    future_bit = own_write_due ? pending_bit : watch_bit_q;
  end

  always_comb begin
    if (rst_ni) begin
      for (int op = 0; op < Ops; op++) begin
        if (op_write_due[op]) begin
          `FV_BIT (u_alloc.u_bitmap.byte_q[op][watch_slot_i[2:0]]
                  == (op_watched[op] ? u_alloc.u_bitmap.alloc_q[op] : watch_bit_q));
        end
      end
    end
  end

`ifndef FV_ALLOC_GROUP
  // Holders of the watched slot: at most one at a time, and the bit is set
  // while there is one
  logic [PrefetchDepth-1:0] own_prefetch;
  logic                     own_answer;
  logic [Ops-1:0]           own_op;
  logic                     own_stage;
  logic [1:0]               own_intake;
  logic [4:0]               own_divide;

  // One bit per place that can hold the slot. A vector shorter than the
  // concatenation below silently drops the top prefetch entry, so the width
  // is checked at elaboration.
  localparam int unsigned Holders = PrefetchDepth + 3 + Ops + 1 + 2 + 5;

  logic [Holders-1:0]       owners;
  logic [SlotParts-1:0]     slot_parts;

  if ($bits(owners) != $bits({own_prefetch, own_answer, handout, held_q, own_op, own_stage,
                              own_intake, own_divide})) begin : g_owners_width
    $error("owners does not cover every holder of the watched slot");
  end

  always_comb begin
    for (int entry = 0; entry < PrefetchDepth; entry++) begin
      own_prefetch[entry] = u_alloc.u_prefetch.valid_q[watch_class][entry]
                         && u_alloc.u_prefetch.slot_q[watch_class][entry] == watch_slot_i;
    end
    own_answer = u_alloc.u_answer.valid_q && u_alloc.u_answer.ok_q
              && u_alloc.u_answer.class_q == watch_class_i && u_alloc.u_answer.index_q == watch_slot_i;
    for (int op = 0; op < Ops; op++) begin
      own_op[op] = op_watched[op] && op_state[op] != StFree && !op_answered[op]
                && u_alloc.u_bitmap.error_q[op] == ErrNone;
      if (u_alloc.u_bitmap.alloc_q[op]) begin
        own_op[op] = own_op[op] && op_state[op] inside {StNeedWrite, StWriting, StDone};
      end else if (!u_alloc.u_bitmap.keep_q[op]) begin
        own_op[op] = own_op[op] && op_state[op] inside {StNeedRead, StReading};
      end
    end
    own_stage = u_alloc.u_stage.valid_q && u_alloc.u_stage.class_q == watch_class_i
             && u_alloc.u_stage.index_q == watch_slot_i
             && ((u_alloc.u_stage.kind_q == KindFree && !u_alloc.u_stage.misaligned_q)
                 || u_alloc.u_stage.kind_q == KindDrain);
    for (int position = 0; position < 2; position++) begin
      logic [0:0] slot;
      slot = u_alloc.u_divide.u_intake.read_ptr_q + 1'(position);
      own_intake[position] = 2'(position) < u_alloc.u_divide.u_intake.count_q
                          && u_alloc.u_divide.u_intake.storage_q[slot][2*SectorW+ClassW-1:2*SectorW]
                             == watch_class_i
                          && u_alloc.u_divide.u_intake.storage_q[slot][2*SectorW-1:SectorW]
                             == watch_location;
    end
    for (int stage = 0; stage < 5; stage++) begin
      own_divide[stage] = u_alloc.u_divide.valid_q[stage]
                       && u_alloc.u_divide.class_q[stage] == watch_class_i
                       && u_alloc.u_divide.location_q[stage] == watch_location;
    end
    owners = {own_prefetch, own_answer, handout, held_q, own_op, own_stage, own_intake, own_divide};

    // Pairs rather than a count, because a solver takes pairwise exclusions
    // far more easily than an adder tree
    slot_parts = '0;
    for (int first = 0; first < Holders; first++) begin
      for (int second = first + 1; second < Holders; second++) begin
        if (owners[first] && owners[second]) begin
          if (first >= Holders - PrefetchDepth) slot_parts[PartPrefetchTwice] = 1'b1;
          else if (second >= Holders - PrefetchDepth) slot_parts[PartPrefetchShared] = 1'b1;
          else slot_parts[PartOthersShared] = 1'b1;
        end
      end
    end
    slot_parts[PartBitClear] = owners != '0 && !future_bit;
    if (!rst_ni) slot_parts = '0;
  end

  // Each part can be proved in a run of its own. The other parts are then
  // assumed one cycle late, as they held in the step before, so no run leans
  // on a fact in the same cycle that another run proves from it.
  logic [SlotParts-1:0] slot_parts_q = '0;

  always_ff @(posedge clk_i) slot_parts_q <= slot_parts;

  always_comb begin
    for (int part = 0; part < SlotParts; part++) begin
      if (part == SlotPart || SlotPart == SlotParts) assert (!slot_parts[part]);
      else assume (!slot_parts_q[part]);
    end
  end
`endif

  // Divider stages hold the partial quotient and remainder of their offset
  always_comb begin
    if (rst_ni) begin
      for (int position = 0; position < 2; position++) begin
        logic [0:0]         slot;
        logic [ClassW-1:0]  entry_class;
        logic [SectorW-1:0] entry_base;
        slot = u_alloc.u_divide.u_intake.read_ptr_q + 1'(position);
        entry_class = u_alloc.u_divide.u_intake.storage_q[slot][2*SectorW+ClassW-1:2*SectorW];
        entry_base  = u_alloc.u_divide.u_intake.storage_q[slot][SectorW-1:0];
        if (2'(position) < u_alloc.u_divide.u_intake.count_q) begin
          `FV_DIVIDE (entry_base == ((entry_class == '0) ? '0 : cfg_i.class_sector_base[entry_class]));
        end
      end
      `FV_DIVIDE (u_alloc.u_divide.u_intake.count_q <= 2'd2);
      `FV_DIVIDE (u_alloc.u_divide.u_intake.write_ptr_q
              == u_alloc.u_divide.u_intake.read_ptr_q + 1'(u_alloc.u_divide.u_intake.count_q));
      for (int stage = 0; stage < 5; stage++) begin
        logic [ClassW-1:0]  stage_class;
        logic [SectorW-1:0] stage_base;
        logic [SectorW:0]   offset;
        logic [31:0]        dividend;
        logic [31:0]        top;
        logic [31:0]        divisor;
        stage_class = u_alloc.u_divide.class_q[stage];
        stage_base  = (stage_class == '0) ? '0 : cfg_i.class_sector_base[stage_class];
        offset      = {1'b0, u_alloc.u_divide.location_q[stage]} - {1'b0, stage_base};
        dividend    = 32'(offset[SectorW-1:0]);
        top         = (stage == 0) ? '0 : dividend >> (32 - 8 * stage);
        divisor     = (stage_class == '0) ? 32'd1 : 32'(stage_class);
        if (u_alloc.u_divide.valid_q[stage]) begin
          `FV_DIVIDE (u_alloc.u_divide.divisor_q[stage] == 3'(divisor));
          `FV_DIVIDE (u_alloc.u_divide.below_q[stage] == offset[SectorW]);
          `FV_DIVIDE (u_alloc.u_divide.dividend_q[stage] == dividend << (8 * stage));
          `FV_DIVIDE (u_alloc.u_divide.remainder_q[stage] < 3'(divisor));
          `FV_DIVIDE (u_alloc.u_divide.quotient_q[stage] <= top);
          `FV_DIVIDE (times_class(u_alloc.u_divide.quotient_q[stage], 3'(divisor))
                  + 32'(u_alloc.u_divide.remainder_q[stage]) == top);
        end
      end
    end
  end

  // Prefetch levels: entries on their way in are counted, so a class never
  // takes more than its prefetch holds
  logic [NumClasses-1:0][3:0] refill_ops;
  logic [NumClasses-1:0][3:0] keep_ops;

  always_comb begin
    for (int size_class = 0; size_class < NumClasses; size_class++) begin
      refill_ops[size_class] = 4'(u_alloc.u_stage.valid_q && u_alloc.u_stage.kind_q == KindRefill
                                  && u_alloc.u_stage.class_q == ClassW'(size_class));
      keep_ops[size_class] = 4'(u_alloc.u_stage.valid_q && u_alloc.u_stage.kind_q == KindFree
                                && u_alloc.u_stage.keep_q
                                && u_alloc.u_stage.class_q == ClassW'(size_class));
      for (int op = 0; op < Ops; op++) begin
        if (op_held[op] && !op_answered[op] && u_alloc.u_bitmap.class_q[op] == ClassW'(size_class)) begin
          refill_ops[size_class] = refill_ops[size_class] + 4'(u_alloc.u_bitmap.alloc_q[op]);
          keep_ops[size_class] = keep_ops[size_class] + 4'(u_alloc.u_bitmap.keep_q[op]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int size_class = 0; size_class < NumClasses; size_class++) begin
        `FV_PREFETCH (4'(u_alloc.u_classes.refill_inbound_q[size_class]) == refill_ops[size_class]);
        `FV_PREFETCH (4'(u_alloc.u_classes.free_inbound_q[size_class]) == keep_ops[size_class]);
        `FV_PREFETCH (u_alloc.prefetch_level[size_class] <= LevelW'(PrefetchDepth));
      end
      if (u_alloc.u_refill.state_q == 3'd1) begin
        `FV_PREFETCH (u_alloc.prefetch_level[u_alloc.u_refill.class_q] - LevelW'(u_alloc.u_refill.size)
                <= LevelW'(PrefetchDepth - RefillEntries));
      end
      `FV_PREFETCH (u_alloc.u_refill.remaining_q <= 5'(RefillEntries));
      `FV_PREFETCH (u_alloc.u_refill.state_q <= 3'd4);
      if (u_alloc.u_stage.valid_q) `FV_PREFETCH (u_alloc.u_stage.kind_q != 2'd3);
      if (u_alloc.u_stage.valid_q && u_alloc.u_stage.kind_q == KindDrain) begin
        `FV_PREFETCH (u_alloc.u_stage.class_q == watch_class_i);
      end
    end
  end

  // Reach a second hand-out of the watched slot
  logic handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handed_q <= 1'b0;
    else if (handout) handed_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) cover (handout && handed_q);
  end
endmodule
