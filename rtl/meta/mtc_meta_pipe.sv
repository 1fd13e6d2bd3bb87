// Lookup pipeline of the metadata cache. Stage 0 (mtc_meta_arbiter) picks one
// operation a cycle and reads its set. Stage 1 compares tags, applies the lock
// rules and decides everything in the same cycle, so a hit answers two cycles
// after its handshake. Nothing waits in the pipeline: an operation that cannot
// finish answers retry with its reason and the requester waits for the wake-up.
module mtc_meta_pipe
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays = mtc_pkg::CacheWays,
    parameter int unsigned Mshrs = mtc_pkg::Mshrs,
    parameter int unsigned LockEntries = mtc_meta_pkg::LockEntries,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays),
    localparam int unsigned MshrBits = $clog2(Mshrs)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    // requesters
    input  meta_req_t  host_req_i,
    output logic       host_req_ready_o,
    output meta_rsp_t  host_rsp_o,
    input  logic       host_stale_i,
    input  meta_req_t  mig_req_i,
    output logic       mig_req_ready_o,
    output meta_rsp_t  mig_rsp_o,
    input  meta_req_t  ctrl_req_i,
    output logic       ctrl_req_ready_o,
    output meta_rsp_t  ctrl_rsp_o,
    output meta_wake_t wake_o,

    output job_start_t             job_start_o,
    input  logic        [Jobs-1:0] job_slot_free_i,
    input  logic                   frame_avail_i,
    input  logic                   frame_wait_i,
    input  logic                   frame_freed_i,
    output alloc_free_t            free_o,
    input  logic                   free_ready_i,

    // MSHR file
    output logic         [    PageW-1:0] s1_page_o,
    input  logic                         mshr_match_i,
    input  logic         [   MshrBits:0] mshr_set_count_i,
    input  logic                         mshr_free_valid_i,
    output logic                         mshr_alloc_o,
    output logic         [NearAddrW-1:0] mshr_alloc_addr_o,
    output requester_t                   mshr_alloc_requester_o,
    output logic                         mshr_alloc_copy_o,
    output meta_fields_t                 mshr_alloc_fields_o,
    input  logic                         mshr_ready_i,
    input  logic         [ MshrBits-1:0] mshr_ready_index_i,
    input  logic         [    PageW-1:0] mshr_ready_page_i,
    output logic                         mshr_inject_o,
    output logic         [ MshrBits-1:0] mshr_fill_index_o,
    input  meta_fields_t                 mshr_fill_fields_i,
    input  logic                         mshr_fill_dirty_i,
    input  requester_t                   mshr_fill_requester_i,
    output logic                         mshr_fill_done_o,
    output logic                         mshr_fill_park_o,
    output logic                         mshr_unpark_o,

    // victim buffer
    input  logic                       victim_match_i,
    input  meta_fields_t               victim_match_fields_i,
    input  logic                       victim_full_i,
    output logic                       victim_push_o,
    output logic         [  PageW-1:0] victim_push_page_o,
    output meta_fields_t               victim_push_fields_o,
    input  logic                       victim_slot_free_i,
    input  logic                       victim_done_valid_i,
    input  logic         [SetBits-1:0] victim_done_set_i,

    // flush and init
    input  logic                 walk_valid_i,
    input  logic [  SetBits-1:0] walk_set_i,
    input  logic [     WayW-1:0] walk_way_i,
    output logic                 walk_accept_o,
    output logic                 start_flush_o,
    output logic                 start_init_o,
    output logic [ MetaTagW-1:0] start_tag_o,
    input  logic                 walker_busy_i,
    input  logic                 block_all_i,
    input  logic                 clear_i,
    input  logic                 failed_block_i,
    input  logic                 scan_read_i,
    input  logic [  SetBits-1:0] scan_set_i,
    output logic [CacheWays-1:0] scan_dirty_o,
    output logic                 dirtied_o,
    output logic                 empty_o,
    output logic [   BlockW-1:0] s1_block_o
);
  `include "mtc_assert.svh"

  localparam int unsigned TagW = PageW - SetBits;

  // Stage 0
  logic                                  s0_read;
  logic     [    SetBits-1:0]            s0_set;
  pipe_op_t                              s1_q;
  logic                                  store_busy;
  logic                                  release_room;
  logic     [LockEntries-1:0][PageW-1:0] lock_page;
  logic     [    SetBits-1:0]            set;

  mtc_meta_arbiter #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .LockEntries (LockEntries)
  ) u_arbiter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .host_req_i        (host_req_i),
      .host_req_ready_o  (host_req_ready_o),
      .mig_req_i         (mig_req_i),
      .mig_req_ready_o   (mig_req_ready_o),
      .ctrl_req_i        (ctrl_req_i),
      .ctrl_req_ready_o  (ctrl_req_ready_o),
      .store_busy_i      (store_busy),
      .mshr_ready_i      (mshr_ready_i),
      .mshr_ready_index_i(MshrW'(mshr_ready_index_i)),
      .mshr_ready_page_i (mshr_ready_page_i),
      .mshr_inject_o     (mshr_inject_o),
      .walk_valid_i      (walk_valid_i),
      .walk_set_i        (walk_set_i),
      .walk_way_i        (walk_way_i),
      .walk_accept_o     (walk_accept_o),
      .walker_busy_i     (walker_busy_i),
      .block_all_i       (block_all_i),
      .release_room_i    (release_room),
      .lock_page_i       (lock_page),
      .read_o            (s0_read),
      .read_set_o        (s0_set),
      .s1_o              (s1_q)
  );

  assign set = s1_q.set[SetBits-1:0];

  // ---------------------------------------------------------------------------
  // Storage and locks
  // ---------------------------------------------------------------------------
  way_row_t   [CacheWays-1:0] row;
  way_flags_t [CacheWays-1:0] flags;
  logic       [    PlruW-1:0] plru;
  logic                       flags_write;
  way_flags_t [CacheWays-1:0] flags_next;
  logic       [    PlruW-1:0] plru_next;
  logic                       ram_write;
  logic       [  SetBits-1:0] ram_set;
  logic       [     WayW-1:0] ram_way;
  way_row_t                   ram_row;

  mtc_meta_store #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (s0_read),
      .read_set_i   (s0_set),
      .row_o        (row),
      .set_i        (set),
      .flags_o      (flags),
      .plru_o       (plru),
      .flags_write_i(flags_write),
      .flags_i      (flags_next),
      .plru_i       (plru_next),
      .write_i      (ram_write),
      .write_set_i  (ram_set),
      .write_way_i  (ram_way),
      .write_row_i  (ram_row),
      .busy_o       (store_busy),
      .clear_i      (clear_i),
      .scan_read_i  (scan_read_i),
      .scan_set_i   (scan_set_i),
      .scan_dirty_o (scan_dirty_o),
      .dirtied_o    (dirtied_o)
  );

  logic                                  lock_hit;
  job_kind_e                             lock_hit_kind;
  logic      [  CacheWays-1:0]           pinned;
  logic                                  lock_job_valid;
  logic      [      PageW-1:0]           lock_job_page;
  logic      [       WayW-1:0]           lock_job_way;
  logic                                  lock_job_abort;
  logic                                  lock_free_valid;
  logic      [       JobW-1:0]           lock_free_job;
  logic                                  lock_free_spare;
  logic                                  background_full;
  logic                                  lock_take;
  logic      [      PageW-1:0]           lock_take_page;
  logic      [       WayW-1:0]           lock_take_way;
  job_kind_e                             lock_take_kind;
  logic                                  lock_abort;
  logic                                  lock_release;
  logic      [LockEntries-1:0]           lock_valid;
  logic      [LockEntries-1:0][WayW-1:0] lock_way;

  mtc_meta_lock #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .LockEntries (LockEntries)
  ) u_lock (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .page_i           (s1_q.req.page),
      .hit_o            (lock_hit),
      .hit_job_o        (),
      .hit_kind_o       (lock_hit_kind),
      .pinned_o         (pinned),
      .job_i            (s1_q.req.commit.job),
      .job_valid_o      (lock_job_valid),
      .job_page_o       (lock_job_page),
      .job_way_o        (lock_job_way),
      .job_abort_o      (lock_job_abort),
      .job_slot_free_i  (job_slot_free_i),
      .free_valid_o     (lock_free_valid),
      .free_job_o       (lock_free_job),
      .free_spare_o     (lock_free_spare),
      .background_full_o(background_full),
      .take_i           (lock_take),
      .take_job_i       (lock_free_job),
      .take_page_i      (lock_take_page),
      .take_way_i       (lock_take_way),
      .take_kind_i      (lock_take_kind),
      .abort_i          (lock_abort),
      .release_i        (lock_release),
      .release_job_i    (s1_q.req.commit.job),
      .valid_o          (lock_valid),
      .page_o           (lock_page),
      .way_o            (lock_way)
  );

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  logic         [ PageW-1:0] page;
  logic                      hit;
  logic         [  WayW-1:0] hit_way;
  meta_fields_t              current;
  logic         [MshrBits:0] set_limit;
  logic                      victim_ok;
  logic         [  WayW-1:0] victim_way;
  logic                      victim_dirty;
  logic         [ PageW-1:0] victim_page;
  meta_fields_t              victim_fields;

  assign page      = s1_q.req.page;
  assign s1_page_o = page;

  mtc_meta_match #(
      .CacheEntries(CacheEntries),
      .CacheWays   (CacheWays),
      .Mshrs       (Mshrs)
  ) u_match (
      .tag_i          (page[PageW-1:SetBits]),
      .set_i          (set),
      .row_i          (row),
      .flags_i        (flags),
      .plru_i         (plru),
      .pinned_i       (pinned),
      .failed_block_i (failed_block_i),
      .hit_o          (hit),
      .hit_way_o      (hit_way),
      .current_o      (current),
      .set_limit_o    (set_limit),
      .victim_ok_o    (victim_ok),
      .victim_way_o   (victim_way),
      .victim_dirty_o (victim_dirty),
      .victim_page_o  (victim_page),
      .victim_fields_o(victim_fields)
  );

  // A host lookup whose tracker already knows its outcome, from the demand
  // job of a read or the failed promotion of a write, is answered Aborted and
  // changes nothing. The host port flags the ones it heard of in time, and the
  // wake-up of the operation just ahead in stage 1 is matched here.
  logic s1_host_lookup;
  logic host_stale;

  assign s1_host_lookup = s1_q.valid && s1_q.kind == PipeRequest && s1_q.port == PortHost
      && s1_q.req.op inside {MetaLookupRead, MetaLookupWrite};
  assign host_stale = s1_host_lookup && (host_stale_i
      || (s1_q.req.op == MetaLookupRead && wake_o.fill_job_valid
          && wake_o.fill_tag == s1_q.req.tag)
      || (s1_q.req.op == MetaLookupWrite && wake_o.unlock_valid && wake_o.unlock_fail_writes
          && wake_o.unlock_page == page));

  // While a host write waits for a frame, a demand read does not take the
  // last free lock entry. Serve jobs could otherwise hold every entry, so the
  // sweep would never lock a page to demote and no frame would be freed.
  logic read_lock_ok;

  assign read_lock_ok = lock_free_valid && (!frame_wait_i || lock_free_spare);

  // Decision
  meta_rsp_t  rsp_d;
  meta_port_e rsp_port_d;
  job_start_t job_start_d;
  meta_wake_t wake_d;
  logic       release_push;
  logic       release_frame;
  logic       release_far;

  always_comb begin
    meta_fields_t updated;
    logic         wants_job;
    job_kind_e    job_kind;
    requester_t   requester;

    rsp_d = '0;
    rsp_d.valid    = s1_q.valid && (s1_q.kind == PipeRequest)
        && (s1_q.req.op != MetaFlush) && (s1_q.req.op != MetaInit);
    rsp_d.tag = s1_q.req.tag;
    rsp_d.op = s1_q.req.op;
    rsp_port_d = s1_q.port;
    job_start_d = '0;
    wake_d = '0;
    flags_write = 1'b0;
    flags_next = flags;
    plru_next = plru;
    ram_write = 1'b0;
    ram_set = set;
    ram_way = hit_way;
    ram_row = '{tag: TagBits'(page[PageW-1:SetBits]), fields: current};
    lock_take = 1'b0;
    lock_take_page = page;
    lock_take_way = hit_way;
    lock_take_kind = JobPromoteRead;
    lock_abort = 1'b0;
    lock_release = 1'b0;
    mshr_alloc_o = 1'b0;
    mshr_alloc_copy_o = victim_match_i;
    mshr_alloc_fields_o = victim_match_fields_i;
    mshr_alloc_requester_o = '{
        valid: 1'b1,
        port: s1_q.port,
        op: s1_q.req.op,
        tag: s1_q.req.tag,
        first_line: s1_q.req.first_line,
        last_line: s1_q.req.last_line
    };
    mshr_fill_done_o = 1'b0;
    mshr_fill_park_o = 1'b0;
    victim_push_o = 1'b0;
    victim_push_page_o = victim_page;
    victim_push_fields_o = victim_fields;
    release_push = 1'b0;
    release_frame = 1'b0;
    release_far = 1'b0;
    start_flush_o = 1'b0;
    start_init_o = 1'b0;
    updated = current;
    wants_job = 1'b0;
    job_kind = JobPromoteRead;
    requester = mshr_fill_requester_i;

    job_start_d.job = lock_free_job;
    job_start_d.page = page;
    job_start_d.fwd_tag = s1_q.req.tag[ReadTagW-1:0];
    job_start_d.fwd_first = s1_q.req.first_line;
    job_start_d.fwd_last = s1_q.req.last_line;
    job_start_d.fields = current;

    if (s1_q.valid) begin
      case (s1_q.kind)
        // -------------------------------------------------------------------
        PipeFill: begin
          if (hit) begin
            mshr_fill_done_o = 1'b1;
            wake_d.mshr_free = 1'b1;
          end else if (!victim_ok || (victim_dirty && victim_full_i)) begin
            mshr_fill_park_o = 1'b1;
          end else begin
            updated = failed_block_i ? quarantined_fields() : mshr_fill_fields_i;
            ram_write = 1'b1;
            ram_way = victim_way;
            ram_row = '{tag: TagBits'(page[PageW-1:SetBits]), fields: updated};
            flags_write = 1'b1;
            flags_next[victim_way] = '{
                valid: 1'b1,
                dirty: mshr_fill_dirty_i,
                referenced: updated.referenced,
                incompressible: updated.incompressible
            };
            plru_next = plru_touch(plru, victim_way);
            victim_push_o = victim_dirty;
            mshr_fill_done_o = 1'b1;

            wake_d.fill_valid = 1'b1;
            wake_d.fill_page = page;
            wake_d.mshr_free = 1'b1;
            wake_d.set_valid = 1'b1;
            wake_d.set = SetW'(set);

            // The fill starts the demand job of the request that missed
            if (requester.valid && requester.port == PortHost) begin
              if (requester.op == MetaLookupRead && updated.state == PageFar) begin
                wants_job = 1'b1;
                job_kind  = JobPromoteRead;
              end
              if (requester.op == MetaLookupWrite && frame_avail_i) begin
                wants_job = (updated.state == PageFar) || (updated.state == PageZero);
                job_kind  = (updated.state == PageFar) ? JobPromoteWrite : JobZeroFill;
              end
            end
            if (wants_job && ((job_kind == JobPromoteRead) ? read_lock_ok : lock_free_valid)) begin
              lock_take             = 1'b1;
              lock_take_way         = victim_way;
              lock_take_kind        = job_kind;
              job_start_d.valid     = 1'b1;
              job_start_d.kind      = job_kind;
              job_start_d.fields    = updated;
              job_start_d.fwd_tag   = requester.tag[ReadTagW-1:0];
              job_start_d.fwd_first = requester.first_line;
              job_start_d.fwd_last  = requester.last_line;
              wake_d.fill_job_valid = 1'b1;
              wake_d.fill_job       = lock_free_job;
              wake_d.fill_tag       = requester.tag;
            end
          end
        end

        // -------------------------------------------------------------------
        PipeWalk: begin
          if (flags[s1_q.way].valid && flags[s1_q.way].dirty && !victim_full_i) begin
            victim_push_o                       = 1'b1;
            victim_push_page_o                  = {row[s1_q.way].tag[TagW-1:0], set};
            victim_push_fields_o                = row[s1_q.way].fields;
            victim_push_fields_o.referenced     = flags[s1_q.way].referenced;
            victim_push_fields_o.incompressible = flags[s1_q.way].incompressible;
            flags_write                         = 1'b1;
            flags_next[s1_q.way].dirty          = 1'b0;
          end
        end

        // -------------------------------------------------------------------
        default: begin
          rsp_d.status = MetaStatOk;
          rsp_d.fields = current;

          case (s1_q.req.op)
            MetaCommit: begin
              rsp_d.fields = s1_q.req.commit.fields;
              if (!lock_job_valid) begin
                rsp_d.status = MetaStatFailed;
              end else if (s1_q.req.commit.commit_if_clean && lock_job_abort) begin
                rsp_d.status = MetaStatAborted;
              end else begin
                ram_write = 1'b1;
                ram_way = lock_job_way;
                ram_row = '{
                    tag: TagBits'(lock_job_page[PageW-1:SetBits]),
                    fields: s1_q.req.commit.fields
                };
                flags_write = 1'b1;
                flags_next[lock_job_way] = '{
                    valid: 1'b1,
                    dirty: 1'b1,
                    referenced: s1_q.req.commit.fields.referenced,
                    incompressible: s1_q.req.commit.fields.incompressible
                };
              end
            end

            MetaUnlock: begin
              rsp_d.fields = '0;
              if (!lock_job_valid) begin
                rsp_d.status = MetaStatFailed;
              end else begin
                lock_release              = 1'b1;
                wake_d.unlock_valid       = 1'b1;
                wake_d.unlock_page        = lock_job_page;
                wake_d.unlock_fail_writes = s1_q.req.fail_writes;
              end
            end

            MetaFlush: start_flush_o = 1'b1;

            MetaInit: start_init_o = 1'b1;

            default: begin
              if (host_stale) begin
                rsp_d.fields = '0;
                rsp_d.status = MetaStatAborted;
              end else if (!hit) begin
                // Miss: join a fill, or take an MSHR for one
                rsp_d.fields = '0;
                rsp_d.status = MetaStatRetry;
                rsp_d.reason = RetryMiss;
                if (mshr_match_i) begin
                  rsp_d.reason = RetryMiss;
                end else if (pinned == '1) begin
                  rsp_d.reason = RetrySetPinned;
                end else if (mshr_set_count_i >= set_limit) begin
                  rsp_d.reason = RetrySetBusy;
                end else if (!mshr_free_valid_i) begin
                  rsp_d.reason = RetryMshrFull;
                end else begin
                  mshr_alloc_o = 1'b1;
                end
              end else begin
                flags_write = 1'b1;
                plru_next   = plru_touch(plru, hit_way);
                case (s1_q.req.op)
                  MetaLookupRead, MetaLookupWrite: begin
                    if (lock_hit && lock_hit_kind != JobDemote) begin
                      rsp_d.status = MetaStatRetry;
                      rsp_d.reason = RetryLocked;
                    end else if (current.state == PageNear) begin
                      updated.referenced = 1'b1;
                      if (s1_q.req.op == MetaLookupWrite) begin
                        updated.incompressible = 1'b0;
                        lock_abort             = lock_hit;
                        if (current.incompressible) flags_next[hit_way].dirty = 1'b1;
                      end
                      flags_next[hit_way].referenced     = 1'b1;
                      flags_next[hit_way].incompressible = updated.incompressible;
                      if (!current.referenced) flags_next[hit_way].dirty = 1'b1;
                      rsp_d.fields = updated;
                    end else if (s1_q.req.op == MetaLookupRead && current.state != PageFar) begin
                      rsp_d.status = MetaStatOk;
                    end else if (s1_q.req.op == MetaLookupWrite
                                 && current.state == PageQuarantined) begin
                      rsp_d.status = MetaStatOk;
                    end else begin
                      // FAR read, or ZERO or FAR write: this lookup creates the job
                      rsp_d.status = MetaStatRetry;
                      job_kind = (s1_q.req.op == MetaLookupRead) ? JobPromoteRead
                          : (current.state == PageFar) ? JobPromoteWrite : JobZeroFill;
                      if (lock_hit) begin
                        rsp_d.reason = RetryLocked;
                      end else if (s1_q.req.op == MetaLookupWrite && !frame_avail_i) begin
                        rsp_d.reason = RetryNoFrame;
                      end else if ((s1_q.req.op == MetaLookupRead) ? !read_lock_ok
                                   : !lock_free_valid) begin
                        rsp_d.reason = RetryNoLock;
                      end else begin
                        lock_take = 1'b1;
                        lock_take_kind = job_kind;
                        job_start_d.valid = 1'b1;
                        job_start_d.kind = job_kind;
                        rsp_d.job = lock_free_job;
                        rsp_d.status = (s1_q.req.op == MetaLookupRead) ? MetaStatJob
                            : MetaStatRetry;
                        rsp_d.reason = RetryLocked;
                      end
                    end
                  end

                  // The reference bit goes back to the table with the entry
                  MetaSweepPeek: begin
                    if (current.state == PageNear) begin
                      flags_next[hit_way].referenced = 1'b0;
                      if (current.referenced) flags_next[hit_way].dirty = 1'b1;
                    end
                  end

                  MetaSetRef: begin
                    flags_next[hit_way].referenced = 1'b1;
                    if (!current.referenced) flags_next[hit_way].dirty = 1'b1;
                    rsp_d.fields.referenced = 1'b1;
                  end

                  MetaLockSweep: begin
                    if (current.state != s1_q.req.expect_state || lock_hit || !lock_free_valid
                        || background_full) begin
                      rsp_d.status = MetaStatFailed;
                    end else begin
                      lock_take         = 1'b1;
                      lock_take_kind    = s1_q.req.job_kind;
                      job_start_d.valid = 1'b1;
                      job_start_d.kind  = s1_q.req.job_kind;
                      rsp_d.job         = lock_free_job;
                    end
                  end

                  MetaQuarantine: begin
                    if (lock_hit) begin
                      rsp_d.status = MetaStatRetry;
                      rsp_d.reason = RetryLocked;
                    end else begin
                      // Keep the locations that are valid, flagged the way a
                      // release reads them
                      case (current.state)
                        PageNear: begin
                          updated.incompressible = 1'b1;
                          updated.size_class     = '0;
                        end
                        PageFar: updated.incompressible = 1'b0;
                        PageZero: begin
                          updated.incompressible = 1'b0;
                          updated.size_class     = '0;
                        end
                        default: ;
                      endcase
                      updated.state = PageQuarantined;
                      ram_write = 1'b1;
                      ram_row = '{tag: TagBits'(page[PageW-1:SetBits]), fields: updated};
                      flags_next[hit_way].dirty = 1'b1;
                      flags_next[hit_way].incompressible = updated.incompressible;
                      rsp_d.fields = updated;
                    end
                  end

                  MetaRelease: begin
                    if (lock_hit) begin
                      rsp_d.status = MetaStatRetry;
                      rsp_d.reason = RetryLocked;
                    end else begin
                      release_frame = (current.state == PageNear)
                          || (current.state == PageQuarantined && current.incompressible);
                      release_far = (current.state == PageFar)
                          || (current.state == PageQuarantined && current.size_class != '0);
                      release_push = release_frame || release_far;
                      ram_write = 1'b1;
                      ram_row = '{tag: TagBits'(page[PageW-1:SetBits]), fields: '0};
                      flags_next[hit_way].dirty = 1'b1;
                      flags_next[hit_way].referenced = 1'b0;
                      flags_next[hit_way].incompressible = 1'b0;
                      rsp_d.fields = '0;
                    end
                  end

                  // Commits, unlocks, flushes and inits are decided above, and
                  // no port sends any other operation
                  default: ;
                endcase
              end
            end
          endcase
        end
      endcase
    end
  end

  assign mshr_alloc_addr_o = s1_q.entry_addr;
  assign mshr_fill_index_o = MshrBits'(s1_q.mshr);
  assign mshr_unpark_o     = lock_release || victim_slot_free_i;
  assign start_tag_o       = s1_q.req.tag;
  assign empty_o           = !s1_q.valid;
  assign s1_block_o        = entry_block(s1_q.entry_addr);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  meta_rsp_t  rsp_q;
  meta_port_e rsp_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q       <= '0;
      rsp_port_q  <= PortHost;
      job_start_o <= '0;
      wake_o      <= '0;
    end else begin
      rsp_q       <= rsp_d;
      rsp_port_q  <= rsp_port_d;
      job_start_o <= job_start_d;
      wake_o      <= wake_d;
      if (!wake_d.set_valid && victim_done_valid_i) begin
        wake_o.set_valid <= 1'b1;
        wake_o.set       <= SetW'(victim_done_set_i);
      end
      wake_o.frame_free <= frame_freed_i;
    end
  end

  always_comb begin
    host_rsp_o       = rsp_q;
    mig_rsp_o        = rsp_q;
    ctrl_rsp_o       = rsp_q;
    host_rsp_o.valid = rsp_q.valid && (rsp_port_q == PortHost);
    mig_rsp_o.valid  = rsp_q.valid && (rsp_port_q == PortMig);
    ctrl_rsp_o.valid = rsp_q.valid && (rsp_port_q == PortCtrl);
  end

  // Frees of released pages
  mtc_meta_release u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (release_push),
      .frame_valid_i(release_frame),
      .frame_i      (current.frame),
      .far_valid_i  (release_far),
      .size_class_i (current.size_class),
      .sector_i     (current.sector),
      .room_o       (release_room),
      .free_o       (free_o),
      .free_ready_i (free_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  for (genvar first = 0; first < CacheWays; first++) begin : g_tags
    for (genvar second = first + 1; second < CacheWays; second++) begin : g_pair
      `MTC_ASSERT(TagUnique,
                  !(s1_q.valid && flags[first].valid && flags[second].valid
                    && row[first].tag[TagW-1:0] == row[second].tag[TagW-1:0]),
                  clk_i, rst_ni)
    end
  end

  for (genvar job = 0; job < LockEntries; job++) begin : g_resident
    `MTC_ASSERT(LockedResident,
                !(s1_q.valid && lock_valid[job] && lock_page[job][SetBits-1:0] == set)
                || (flags[lock_way[job]].valid
                    && row[lock_way[job]].tag[TagW-1:0] == lock_page[job][PageW-1:SetBits]),
                clk_i, rst_ni)
  end

  `MTC_ASSERT(ReadLeavesLastLock,
              !(lock_take && lock_take_kind == JobPromoteRead && frame_wait_i && !lock_free_spare),
              clk_i, rst_ni)
  `MTC_ASSERT(FillNeverHits, !(s1_q.valid && s1_q.kind == PipeFill && hit), clk_i, rst_ni)
  `MTC_ASSERT(StaleHostLookup, host_stale_i |-> s1_host_lookup, clk_i, rst_ni)
  `MTC_ASSERT(StaleTakesNoLock, host_stale |-> !lock_take && !lock_abort && !job_start_d.valid,
              clk_i, rst_ni)
  `MTC_ASSERT(StaleWritesNothing, host_stale |-> !mshr_alloc_o && !flags_write && !ram_write,
              clk_i, rst_ni)
endmodule
