// Sequencer of one job slot. A job is created by the metadata unit's lock
// table (job_start_i), gathers its resources (a demand read asks for its frame
// and its stream buffer together), drives the shared datapath through ctl_o
// and ends with its metadata commit, its frees, its error reports and the
// unlock. The watchdog runs from the time the job holds a stream buffer, the
// compressor or its own frame writes.
module mtc_migrate_job
  import mtc_pkg::*;
  import mtc_migrate_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input mtc_cfg_t                   cfg_i,
    input logic     [FrameCountW-1:0] free_frames_i,
    input logic                       frame_wait_i,

    input job_start_t start_i,

    output meta_req_t meta_req_o,
    input  logic      meta_gnt_i,
    input  meta_rsp_t meta_rsp_i,

    output alloc_req_t alloc_req_o,
    input  logic       alloc_gnt_i,
    input  alloc_rsp_t alloc_rsp_i,

    input comp_result_t comp_result_i,

    output logic drain_req_o,
    input  logic drain_gnt_i,
    input  logic drain_answer_i,
    input  logic drain_busy_i,

    output alloc_free_t free_o,
    input  logic        free_gnt_i,

    output err_report_t err_o,
    input  logic        err_gnt_i,

    output mig_events_t events_o,
    output job_ctl_t    ctl_o,
    input  job_stat_t   stat_i
);
  `include "mtc_assert.svh"

  typedef enum logic [4:0] {
    StIdle,
    StAllocFrame,
    StAllocFrameWait,
    StDecode,
    StZeroWrite,
    StWriteDrain,
    StDrainPage,
    StCompress,
    StAllocSlot,
    StAllocSlotWait,
    StFarWrite,
    StMeta,
    StMetaWait,
    StFree,
    StReport,
    StUnlock,
    StUnlockWait,
    StSlotWait
  } state_e;

  localparam logic [JobW-1:0] SlotId = JobW'(Slot);
  localparam int unsigned WriteWaitW = $clog2(ExpiredWriteWaitCycles + 1);

  state_e state_q, state_d;
  job_kind_e kind_q, kind_d;
  logic [PageW-1:0] page_q, page_d;
  meta_fields_t old_q, old_d;
  logic [ReadTagW-1:0] fwd_tag_q, fwd_tag_d;
  logic [LineW-1:0] fwd_first_q, fwd_first_d;
  logic [LineW-1:0] fwd_last_q, fwd_last_d;
  logic [FrameW-1:0] frame_q, frame_d;
  logic frame_valid_q, frame_valid_d;
  logic serve_q, serve_d;
  logic [SectorW-1:0] slot_sector_q, slot_sector_d;
  logic [ClassW-1:0] slot_class_q, slot_class_d;
  logic slot_valid_q, slot_valid_d;
  logic [StreamLenW-1:0] length_q, length_d;
  logic [CrcW-1:0] crc_q, crc_d;
  meta_op_e op_q, op_d;
  meta_fields_t commit_q, commit_d;
  logic if_clean_q, if_clean_d;
  alloc_free_t free_a_q, free_a_d;
  alloc_free_t free_b_q, free_b_d;
  err_report_t err_main_q, err_main_d;
  err_report_t err_retire_q, err_retire_d;
  logic [31:0] timer_q, timer_d;
  logic timer_run_q, timer_run_d;
  logic expired_q, expired_d;
  logic [WriteWaitW-1:0] write_wait_q, write_wait_d;
  logic drain_sent_q, drain_sent_d;
  logic preempted_q, preempted_d;
  logic admitted_q, admitted_d;
  logic parked_q, parked_d;
  mig_events_t               events;

  logic                      background;
  logic                      promotion;
  logic                      write_job;
  logic                      yield_frame;
  logic                      frame_ask;
  logic                      start;
  logic                      meta_answer;
  logic                      alloc_answer;
  logic                      write_wait_over;
  logic                      far_wait_over;
  logic         [ClassW-1:0] far_class;
  meta_fields_t              near_fields;
  meta_fields_t              quarantine_fields;
  meta_fields_t              far_fields;
  meta_fields_t              incompressible_fields;

  assign start = start_i.valid && (start_i.job == SlotId) && (state_q == StIdle);
  assign meta_answer = meta_rsp_i.valid;
  assign alloc_answer = alloc_rsp_i.valid;
  assign background = (kind_q == JobDemote) || (kind_q == JobPromoteBg);
  assign promotion    = (kind_q == JobPromoteRead) || (kind_q == JobPromoteWrite) ||
                        (kind_q == JobPromoteBg);
  assign write_job = (kind_q == JobPromoteWrite) || (kind_q == JobZeroFill);

  // While a host write waits for a frame, a read is served from the stream
  // buffer and a background promotion gives up, so the next frame freed is
  // left for the write
  assign yield_frame = frame_wait_i && ((kind_q == JobPromoteRead) || (kind_q == JobPromoteBg));
  assign frame_ask = (state_q == StAllocFrame) && !yield_frame;

  // An expired job still gives its frame writes a while to answer, so a
  // frame whose writes all end OKAY goes back through the free path
  assign write_wait_over = expired_q && (write_wait_q == WriteWaitW'(ExpiredWriteWaitCycles));
  assign far_wait_over = expired_q && (write_wait_q >= WriteWaitW'(ExpiredFarWaitCycles));

  // Stored size class of a compressed stream
  assign far_class = ClassW'((length_q + StreamLenW'(SectorBytes - 1)) >> 9);

  // Commit payloads
  always_comb begin
    near_fields                          = '0;
    near_fields.state                    = PageNear;
    near_fields.referenced               = 1'b1;
    near_fields.frame                    = frame_q;

    // A quarantined far page keeps its far location so that a release
    // can return the slot
    quarantine_fields                    = '0;
    quarantine_fields.state              = PageQuarantined;
    quarantine_fields.sector             = old_q.sector;
    quarantine_fields.size_class         = old_q.size_class;
    quarantine_fields.length             = old_q.length;
    quarantine_fields.crc                = old_q.crc;

    far_fields                           = '0;
    far_fields.state                     = PageFar;
    far_fields.sector                    = slot_sector_q;
    far_fields.size_class                = slot_class_q;
    far_fields.length                    = length_q;
    far_fields.crc                       = crc_q;

    incompressible_fields                = old_q;
    incompressible_fields.incompressible = 1'b1;
  end

  function automatic err_report_t report(input err_code_e code, input logic [PageW-1:0] page,
                                         input job_kind_e kind, input logic [SectorW-1:0] location,
                                         input logic quarantined);
    err_report_t value;
    value.valid       = 1'b1;
    value.code        = code;
    value.page        = page;
    value.syndrome    = {kind, location};
    value.quarantined = quarantined;
    return value;
  endfunction

  function automatic alloc_free_t frame_free(input logic [FrameW-1:0] frame);
    alloc_free_t value;
    value.valid      = 1'b1;
    value.size_class = '0;
    value.location   = SectorW'(frame);
    return value;
  endfunction

  function automatic alloc_free_t slot_free(input logic [ClassW-1:0] size_class,
                                            input logic [SectorW-1:0] sector);
    alloc_free_t value;
    value.valid      = 1'b1;
    value.size_class = size_class;
    value.location   = sector;
    return value;
  endfunction

  // Sequencer
  always_comb begin
    state_d       = state_q;
    kind_d        = kind_q;
    page_d        = page_q;
    old_d         = old_q;
    fwd_tag_d     = fwd_tag_q;
    fwd_first_d   = fwd_first_q;
    fwd_last_d    = fwd_last_q;
    frame_d       = frame_q;
    frame_valid_d = frame_valid_q;
    serve_d       = serve_q;
    slot_sector_d = slot_sector_q;
    slot_class_d  = slot_class_q;
    slot_valid_d  = slot_valid_q;
    length_d      = length_q;
    crc_d         = crc_q;
    op_d          = op_q;
    commit_d      = commit_q;
    if_clean_d    = if_clean_q;
    free_a_d      = free_a_q;
    free_b_d      = free_b_q;
    err_main_d    = err_main_q;
    err_retire_d  = err_retire_q;
    drain_sent_d  = drain_sent_q;
    preempted_d   = preempted_q;
    parked_d      = parked_q;
    events        = '0;

    unique case (state_q)
      StIdle: begin
        if (start) begin
          kind_d        = start_i.kind;
          page_d        = start_i.page;
          old_d         = start_i.fields;
          fwd_tag_d     = start_i.fwd_tag;
          fwd_first_d   = start_i.fwd_first;
          fwd_last_d    = start_i.fwd_last;
          frame_d       = '0;
          frame_valid_d = 1'b0;
          serve_d       = 1'b0;
          slot_valid_d  = 1'b0;
          free_a_d      = '0;
          free_b_d      = '0;
          err_main_d    = '0;
          err_retire_d  = '0;
          drain_sent_d  = 1'b0;
          preempted_d   = 1'b0;
          parked_d      = 1'b0;
          unique case (start_i.kind)
            JobDemote: begin
              frame_d = start_i.fields.frame;
              state_d = StDrainPage;
            end
            // A background promotion takes a frame only while frames are
            // plentiful, so it never competes with a write waiting for one
            JobPromoteBg:
            state_d = (free_frames_i > cfg_i.high_watermark) && !frame_wait_i ? StAllocFrame : StUnlock;
            default: state_d = StAllocFrame;
          endcase
        end
      end

      StAllocFrame: begin
        if (yield_frame && kind_q == JobPromoteRead) begin
          serve_d = 1'b1;
          state_d = StDecode;
        end else if (yield_frame) begin
          state_d = StUnlock;
        end else if (alloc_gnt_i) begin
          state_d = StAllocFrameWait;
        end
      end

      StAllocFrameWait: begin
        if (alloc_answer) begin
          if (alloc_rsp_i.ok) begin
            frame_d       = alloc_rsp_i.index[FrameW-1:0];
            frame_valid_d = 1'b1;
            state_d       = (kind_q == JobZeroFill) ? StZeroWrite : StDecode;
          end else if (kind_q == JobPromoteRead) begin
            serve_d = 1'b1;
            state_d = StDecode;
          end else begin
            // The write replays and finds no frame, so the metadata unit
            // answers it RetryNoFrame
            state_d = StUnlock;
          end
        end
      end

      StDecode: begin
        if (stat_i.decode_done) begin
          if (expired_q) begin
            err_main_d = report(ErrJobTimeout, page_q, kind_q, old_q.sector, 1'b0);
            state_d    = StWriteDrain;
          end else if (stat_i.preempted) begin
            preempted_d = 1'b1;
            state_d     = StWriteDrain;
          end else begin
            if (stat_i.decode_code != ErrNone) begin
              err_main_d = report(stat_i.decode_code, page_q, kind_q, old_q.sector, 1'b1);
            end
            state_d = StWriteDrain;
          end
        end else if (background && !admitted_d && !cfg_i.enable) begin
          // A background promotion without a stream buffer gives up once the
          // block is disabled, because no buffer is granted to it then
          preempted_d = 1'b1;
          state_d     = StWriteDrain;
        end
      end

      StZeroWrite: begin
        if (stat_i.zero_done) state_d = StWriteDrain;
      end

      // Every frame write of the job has its B, or the wait after the
      // watchdog is over
      StWriteDrain: begin
        if (!stat_i.near_write_busy || write_wait_over) begin
          if (frame_valid_q && (stat_i.near_write_busy || stat_i.near_error)) begin
            err_retire_d = report(ErrRetired, page_q, kind_q, SectorW'(frame_q), 1'b0);
          end else if (frame_valid_q) begin
            free_a_d = frame_free(frame_q);
          end

          if (err_main_q.valid && err_main_q.quarantined) begin
            // Decode failure: quarantine, keeping the far location
            op_d       = MetaCommit;
            commit_d   = quarantine_fields;
            if_clean_d = 1'b0;
            state_d    = StMeta;
          end else if (expired_q) begin
            if (!err_main_q.valid) begin
              err_main_d = report(ErrJobTimeout, page_q, kind_q, SectorW'(frame_q), 1'b0);
            end
            state_d = StFree;
          end else if (stat_i.near_error) begin
            if (kind_q == JobZeroFill) begin
              // The waiting write replays against a quarantined page and
              // answers SLVERR. The entry keeps no location because the
              // frame is retired.
              err_main_d     = report(ErrNearSlverr, page_q, kind_q, SectorW'(frame_q), 1'b1);
              op_d           = MetaCommit;
              commit_d       = '0;
              commit_d.state = PageQuarantined;
              if_clean_d     = 1'b0;
              state_d        = StMeta;
            end else begin
              err_main_d = report(ErrNearSlverr, page_q, kind_q, SectorW'(frame_q), 1'b0);
              state_d    = StFree;
            end
          end else if (preempted_q) begin
            state_d = StFree;
          end else if (serve_q) begin
            op_d    = MetaSetRef;
            state_d = StMeta;
          end else begin
            // Success: the frame now belongs to the page
            free_a_d   = '0;
            op_d       = MetaCommit;
            commit_d   = near_fields;
            if_clean_d = 1'b0;
            state_d    = StMeta;
          end
        end
      end

      // Wait until no host write looked up before the lock is outstanding
      StDrainPage: begin
        if (expired_q) begin
          events.aborted = 1'b1;
          state_d        = StUnlock;
        end else if (drain_answer_i) begin
          drain_sent_d = 1'b0;
          if (!drain_busy_i) state_d = StCompress;
        end else if (drain_gnt_i) begin
          drain_sent_d = 1'b1;
        end
      end

      StCompress: begin
        if (!admitted_d && !cfg_i.enable) begin
          state_d = StUnlock;
        end else if (stat_i.compress_done) begin
          if (stat_i.compress_code != ErrNone) begin
            err_main_d = report(stat_i.compress_code, page_q, kind_q, SectorW'(frame_q), 1'b0);
            state_d    = StReport;
          end else begin
            length_d   = comp_result_i.length;
            crc_d      = comp_result_i.crc;
            if_clean_d = 1'b1;
            op_d       = MetaCommit;
            if (comp_result_i.zero) begin
              commit_d = '0;
              state_d  = StMeta;
            end else if (comp_result_i.incompressible) begin
              commit_d = incompressible_fields;
              state_d  = StMeta;
            end else begin
              state_d = StAllocSlot;
            end
          end
        end
      end

      StAllocSlot: begin
        if (alloc_gnt_i) state_d = StAllocSlotWait;
      end

      StAllocSlotWait: begin
        if (alloc_answer) begin
          if (alloc_rsp_i.ok) begin
            slot_sector_d = alloc_rsp_i.sector;
            slot_class_d  = alloc_rsp_i.size_class;
            slot_valid_d  = 1'b1;
            state_d       = StFarWrite;
          end else begin
            events.empty_ring = 1'b1;
            state_d           = StUnlock;
          end
        end
      end

      StFarWrite: begin
        if (stat_i.far_write_done) begin
          if (expired_q || stat_i.far_write_error) begin
            if (stat_i.far_write_busy || stat_i.far_write_error) begin
              err_retire_d = report(ErrRetired, page_q, kind_q, slot_sector_q, 1'b0);
            end else begin
              free_a_d = slot_free(slot_class_q, slot_sector_q);
            end
            err_main_d = report(expired_q ? ErrJobTimeout : ErrFarSlverr, page_q, kind_q,
                                slot_sector_q, 1'b0);
            state_d = StFree;
          end else begin
            op_d     = MetaCommit;
            commit_d = far_fields;
            state_d  = StMeta;
          end
        end else if (far_wait_over && stat_i.far_write_open) begin
          // The far port still owes an AW that stays valid until taken and
          // the padded beats of every burst it opened. We report and unlock
          // now, and the slot is freed or retired once the burst has its B.
          err_main_d = report(ErrJobTimeout, page_q, kind_q, slot_sector_q, 1'b0);
          parked_d   = 1'b1;
          state_d    = StReport;
        end else if (far_wait_over) begin
          // Never taken up by the far port, so nothing reached the slot
          free_a_d   = slot_free(slot_class_q, slot_sector_q);
          err_main_d = report(ErrJobTimeout, page_q, kind_q, slot_sector_q, 1'b0);
          state_d    = StFree;
        end
      end

      StMeta: begin
        if (meta_gnt_i) state_d = StMetaWait;
      end

      StMetaWait: begin
        if (meta_answer) begin
          state_d = StFree;
          if (op_q == MetaSetRef) begin
            events.serve = 1'b1;
          end else if (kind_q == JobDemote) begin
            if (meta_rsp_i.status != MetaStatOk) begin
              events.aborted = 1'b1;
              if (commit_q.state == PageFar) free_a_d = slot_free(slot_class_q, slot_sector_q);
            end else if (commit_q.state == PageFar) begin
              events.demotion = 1'b1;
              free_a_d        = frame_free(frame_q);
            end else if (commit_q.state == PageZero) begin
              events.zero_page = 1'b1;
              free_a_d         = frame_free(frame_q);
            end else begin
              events.incompressible = 1'b1;
            end
          end else if (promotion && commit_q.state == PageNear) begin
            events.promotion = 1'b1;
            free_b_d         = slot_free(old_q.size_class, old_q.sector);
          end
        end
      end

      StFree: begin
        if (!free_a_q.valid && !free_b_q.valid) begin
          state_d = StReport;
        end else if (free_gnt_i && free_a_q.valid) begin
          free_a_d.valid = 1'b0;
        end else if (free_gnt_i) begin
          free_b_d.valid = 1'b0;
        end
      end

      StReport: begin
        if (!err_main_q.valid && !err_retire_q.valid) begin
          state_d = StUnlock;
        end else if (err_gnt_i && err_main_q.valid) begin
          err_main_d.valid = 1'b0;
        end else if (err_gnt_i) begin
          err_retire_d.valid = 1'b0;
        end
      end

      StUnlock: begin
        if (meta_gnt_i) state_d = StUnlockWait;
      end

      StUnlockWait: begin
        if (meta_answer) state_d = parked_q ? StSlotWait : StIdle;
      end

      // The page is unlocked, and the slot waits for the burst left behind
      StSlotWait: begin
        if (free_a_q.valid) begin
          if (free_gnt_i) begin
            free_a_d.valid = 1'b0;
            state_d        = StIdle;
          end
        end else if (err_retire_q.valid) begin
          if (err_gnt_i) begin
            err_retire_d.valid = 1'b0;
            state_d            = StIdle;
          end
        end else if (!stat_i.far_write_open && !stat_i.far_write_busy) begin
          if (stat_i.far_write_error) begin
            err_retire_d = report(ErrRetired, page_q, kind_q, slot_sector_q, 1'b0);
          end else begin
            free_a_d = slot_free(slot_class_q, slot_sector_q);
          end
        end
      end

      default: state_d = StIdle;
    endcase
  end

  // A background job is admitted once it holds a stream buffer or the
  // compressor
  assign admitted_d = !start && (admitted_q || stat_i.holds);

  // Any error report of the job marks it failed until the next start
  logic failed_q;
  logic failed_d;

  assign failed_d = !start && (failed_q || err_main_d.valid);

  // Watchdog
  always_comb begin
    timer_run_d  = timer_run_q;
    timer_d      = timer_q;
    expired_d    = expired_q;
    write_wait_d = write_wait_q;

    if (expired_q && !write_wait_over) write_wait_d = write_wait_q + 1'b1;

    if (start) begin
      timer_run_d  = 1'b0;
      timer_d      = '0;
      expired_d    = 1'b0;
      write_wait_d = '0;
    end else if (state_q == StDrainPage && state_d != StDrainPage) begin
      // The drain wait has its own bound, and the compressor gets a fresh one
      timer_run_d  = 1'b0;
      timer_d      = '0;
      expired_d    = 1'b0;
      write_wait_d = '0;
    end else begin
      if (stat_i.holds || state_q == StZeroWrite || state_q == StDrainPage) timer_run_d = 1'b1;
      if (timer_run_q && !expired_q) begin
        timer_d = timer_q + 32'd1;
        if (timer_q >= cfg_i.job_timeout) expired_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      kind_q        <= JobPromoteRead;
      page_q        <= '0;
      old_q         <= '0;
      fwd_tag_q     <= '0;
      fwd_first_q   <= '0;
      fwd_last_q    <= '0;
      frame_q       <= '0;
      frame_valid_q <= 1'b0;
      serve_q       <= 1'b0;
      slot_sector_q <= '0;
      slot_class_q  <= '0;
      slot_valid_q  <= 1'b0;
      length_q      <= '0;
      crc_q         <= '0;
      op_q          <= MetaCommit;
      commit_q      <= '0;
      if_clean_q    <= 1'b0;
      free_a_q      <= '0;
      free_b_q      <= '0;
      err_main_q    <= '0;
      err_retire_q  <= '0;
      timer_q       <= '0;
      timer_run_q   <= 1'b0;
      expired_q     <= 1'b0;
      write_wait_q  <= '0;
      drain_sent_q  <= 1'b0;
      preempted_q   <= 1'b0;
      admitted_q    <= 1'b0;
      failed_q      <= 1'b0;
      parked_q      <= 1'b0;
    end else begin
      state_q       <= state_d;
      kind_q        <= kind_d;
      page_q        <= page_d;
      old_q         <= old_d;
      fwd_tag_q     <= fwd_tag_d;
      fwd_first_q   <= fwd_first_d;
      fwd_last_q    <= fwd_last_d;
      frame_q       <= frame_d;
      frame_valid_q <= frame_valid_d;
      serve_q       <= serve_d;
      slot_sector_q <= slot_sector_d;
      slot_class_q  <= slot_class_d;
      slot_valid_q  <= slot_valid_d;
      length_q      <= length_d;
      crc_q         <= crc_d;
      op_q          <= op_d;
      commit_q      <= commit_d;
      if_clean_q    <= if_clean_d;
      free_a_q      <= free_a_d;
      free_b_q      <= free_b_d;
      err_main_q    <= err_main_d;
      err_retire_q  <= err_retire_d;
      timer_q       <= timer_d;
      timer_run_q   <= timer_run_d;
      expired_q     <= expired_d;
      write_wait_q  <= write_wait_d;
      drain_sent_q  <= drain_sent_d;
      preempted_q   <= preempted_d;
      admitted_q    <= admitted_d;
      failed_q      <= failed_d;
      parked_q      <= parked_d;
    end
  end

  // Requests to the shared units
  always_comb begin
    meta_req_o                        = '0;
    meta_req_o.page                   = page_q;
    meta_req_o.tag                    = MetaTagW'(Slot);
    meta_req_o.commit.job             = SlotId;
    meta_req_o.commit.commit_if_clean = if_clean_q;
    meta_req_o.commit.fields          = commit_q;
    meta_req_o.job_kind               = kind_q;
    meta_req_o.op                     = (state_q == StUnlock) ? MetaUnlock : op_q;
    meta_req_o.valid                  = (state_q == StMeta) || (state_q == StUnlock);
    meta_req_o.fail_writes            = (expired_q || failed_q) && write_job;
  end

  assign alloc_req_o.valid      = frame_ask || (state_q == StAllocSlot);
  assign alloc_req_o.size_class = (state_q == StAllocSlot) ? far_class : '0;

  assign drain_req_o            = (state_q == StDrainPage) && !drain_sent_q && !expired_q;

  always_comb begin
    free_o = '0;
    if (state_q == StFree) free_o = free_a_q.valid ? free_a_q : free_b_q;
    if (state_q == StSlotWait) free_o = free_a_q;
  end

  always_comb begin
    err_o = '0;
    if (state_q == StReport) err_o = err_main_q.valid ? err_main_q : err_retire_q;
    if (state_q == StSlotWait) err_o = err_retire_q;
  end

  assign events_o = events;

  // A demand read decodes whether or not it gets a frame, so it asks for its
  // stream buffer while the frame pop is still out. The pop always answers,
  // so the buffer is never held waiting for a frame to be freed.
  logic frame_pending;

  assign frame_pending = (state_q == StAllocFrame) || (state_q == StAllocFrameWait);

  // Control of the shared datapath
  always_comb begin
    ctl_o = '0;
    ctl_o.active = (state_q != StIdle);
    ctl_o.background = background;
    ctl_o.kind = kind_q;
    ctl_o.page = page_q;
    ctl_o.frame = frame_q;
    ctl_o.frame_valid = frame_valid_q && (state_q != StIdle);
    ctl_o.frame_pending = frame_pending;
    ctl_o.decode_req = (state_q == StDecode) || (frame_pending && kind_q == JobPromoteRead);
    ctl_o.serve = serve_q;
    ctl_o.far_sector = old_q.sector;
    ctl_o.far_length = (kind_q == JobDemote) ? length_q : old_q.length;
    ctl_o.far_crc = old_q.crc;
    ctl_o.zero_req = (state_q == StZeroWrite);
    ctl_o.compress_req  = (state_q == StCompress) || (state_q == StAllocSlot) ||
                          (state_q == StAllocSlotWait) || (state_q == StFarWrite);
    ctl_o.far_write_req = (state_q == StFarWrite);
    ctl_o.slot_sector = slot_sector_q;
    ctl_o.slot_valid = slot_valid_q && (state_q != StIdle);
    ctl_o.timeout = expired_q;
    ctl_o.fwd_tag = fwd_tag_q;
    ctl_o.fwd_first = fwd_first_q;
    ctl_o.fwd_last = fwd_last_q;
  end

  // Checks
  `MTC_ASSERT(JobStartsIdle, start_i.valid && start_i.job == SlotId |-> state_q == StIdle, clk_i,
              rst_ni)
  `MTC_ASSERT(MetaOnlyWhenAsked, meta_rsp_i.valid |-> state_q inside {StMetaWait, StUnlockWait},
              clk_i, rst_ni)
  `MTC_ASSERT(AllocOnlyWhenAsked,
              alloc_rsp_i.valid |-> state_q inside {StAllocFrameWait, StAllocSlotWait}, clk_i,
              rst_ni)
  `MTC_ASSERT_STABLE(MetaReqStable, meta_req_o.valid, meta_gnt_i, meta_req_o, clk_i, rst_ni)
  `MTC_ASSERT(TimeoutSetOnlyWhenRunning, expired_q |-> timer_run_q, clk_i, rst_ni)

  logic unused;
  assign unused = ^{stat_i.ids_busy, comp_result_i.valid, alloc_rsp_i.size_class,
                    alloc_rsp_i.index[SectorW-1:FrameW], meta_rsp_i.tag, meta_rsp_i.op,
                    meta_rsp_i.reason, meta_rsp_i.job, meta_rsp_i.fields,
                    cfg_i};

`ifndef SYNTHESIS
  // Ownership: a frame or far slot the job takes from the allocator, or takes
  // from its page by a commit, is freed, retired or committed to the page
  // before the job ends, and every job sends exactly one unlock
  logic       own_frame_q;
  logic       own_slot_q;
  logic       own_old_frame_q;
  logic       own_old_slot_q;
  logic [1:0] unlocks_q;
  logic       commit_ok;
  logic       free_taken;
  logic       retire_taken;
  logic       frees_frame;
  logic       frees_slot;
  logic       frees_old_frame;
  logic       frees_old_slot;
  logic       job_ends;

  assign commit_ok    = state_q == StMetaWait && meta_answer && op_q == MetaCommit
                      && meta_rsp_i.status == MetaStatOk;
  assign free_taken = free_o.valid && free_gnt_i;
  assign retire_taken = err_o.valid && err_gnt_i && err_o.code == ErrRetired;
  assign frees_frame  = free_taken && own_frame_q && free_o.size_class == '0
                      && free_o.location == SectorW'(frame_q);
  assign frees_slot   = free_taken && own_slot_q && free_o.size_class == slot_class_q
                      && free_o.location == slot_sector_q;
  assign frees_old_frame = free_taken && own_old_frame_q && free_o.size_class == '0
                         && free_o.location == SectorW'(old_q.frame);
  assign frees_old_slot  = free_taken && own_old_slot_q && free_o.size_class == old_q.size_class
                         && free_o.location == old_q.sector;
  assign job_ends = (state_q != StIdle) && (state_d == StIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_frame_q     <= 1'b0;
      own_slot_q      <= 1'b0;
      own_old_frame_q <= 1'b0;
      own_old_slot_q  <= 1'b0;
      unlocks_q       <= '0;
    end else begin
      if (start) unlocks_q <= '0;
      else if (state_q == StUnlock && meta_gnt_i) unlocks_q <= unlocks_q + 1'b1;

      if (state_q == StAllocFrameWait && alloc_answer && alloc_rsp_i.ok) own_frame_q <= 1'b1;
      if (state_q == StAllocSlotWait && alloc_answer && alloc_rsp_i.ok) own_slot_q <= 1'b1;

      if (commit_ok && commit_q.state == PageNear && own_frame_q && commit_q.frame == frame_q) begin
        own_frame_q <= 1'b0;
        if (old_q.state == PageFar) own_old_slot_q <= 1'b1;
      end
      if (commit_ok && commit_q.state == PageFar && own_slot_q) own_slot_q <= 1'b0;
      if (commit_ok && kind_q == JobDemote && commit_q.state inside {PageFar, PageZero}) begin
        own_old_frame_q <= 1'b1;
      end

      if (frees_frame || (retire_taken && own_frame_q && err_o.syndrome[SectorW-1:0] ==
                                                          SectorW'(frame_q))) begin
        own_frame_q <= 1'b0;
      end
      if (frees_slot || (retire_taken && own_slot_q && err_o.syndrome[SectorW-1:0] ==
                                                        slot_sector_q)) begin
        own_slot_q <= 1'b0;
      end
      if (frees_old_frame) own_old_frame_q <= 1'b0;
      if (frees_old_slot) own_old_slot_q <= 1'b0;
    end
  end

  `MTC_ASSERT(FreeOwned,
              free_taken |-> frees_frame || frees_slot || frees_old_frame || frees_old_slot, clk_i,
              rst_ni)
  `MTC_ASSERT(NothingHeldAtEnd,
              job_ends |=> !own_frame_q && !own_slot_q && !own_old_frame_q && !own_old_slot_q,
              clk_i, rst_ni)
  `MTC_ASSERT(UnlockOnce, job_ends |-> unlocks_q == 2'd1, clk_i, rst_ni)

  // The watchdog fires once the timer passes the limit, and an expired job
  // waiting for its page drain gives up at once
  `MTC_ASSERT(
      WatchdogFires,
      timer_run_q && !expired_q && !start && timer_q >= cfg_i.job_timeout && !(state_q == StDrainPage && state_d != StDrainPage) |=> expired_q,
      clk_i, rst_ni)
  `MTC_ASSERT(ExpiredDrainEnds, state_q == StDrainPage && expired_q |=> state_q == StUnlock, clk_i,
              rst_ni)
`endif
endmodule
