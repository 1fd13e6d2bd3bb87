// Stage 0 of the metadata pipeline. A fill waiting in the MSHRs goes first,
// then a flush walk, then the three request ports in round robin. The chosen
// operation reads its set from the store and moves to stage 1 in the next
// cycle, so nothing is held here.
module mtc_meta_arbiter
  import mtc_pkg::*;
  import mtc_meta_pkg::*;
#(
    parameter int unsigned CacheEntries = mtc_pkg::CacheEntries,
    parameter int unsigned CacheWays    = mtc_pkg::CacheWays,
    parameter int unsigned LockEntries  = mtc_meta_pkg::LockEntries,
    localparam int unsigned SetBits = $clog2(CacheEntries / CacheWays)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mtc_cfg_t cfg_i,

    input  meta_req_t host_req_i,
    output logic      host_req_ready_o,
    input  meta_req_t mig_req_i,
    output logic      mig_req_ready_o,
    input  meta_req_t ctrl_req_i,
    output logic      ctrl_req_ready_o,

    input  logic               store_busy_i,
    input  logic               mshr_ready_i,
    input  logic [  MshrW-1:0] mshr_ready_index_i,
    input  logic [  PageW-1:0] mshr_ready_page_i,
    output logic               mshr_inject_o,
    input  logic               walk_valid_i,
    input  logic [SetBits-1:0] walk_set_i,
    input  logic [   WayW-1:0] walk_way_i,
    output logic               walk_accept_o,
    input  logic               walker_busy_i,
    input  logic               block_all_i,
    input  logic               release_room_i,

    input logic [LockEntries-1:0][PageW-1:0] lock_page_i,

    output logic                   read_o,
    output logic     [SetBits-1:0] read_set_o,
    output pipe_op_t               s1_o
);
  `include "mtc_assert.svh"

  localparam int unsigned Ports = 3;
  localparam int unsigned LockBits = $clog2(LockEntries);

  pipe_op_t              op;
  pipe_op_t              s1_q;
  logic      [Ports-1:0] port_valid;
  meta_req_t [Ports-1:0] port_req;
  logic      [      1:0] rr_q;
  logic      [      1:0] grant;
  logic                  grant_valid;
  logic                  s0_free;
  logic                  ext_open;
  logic                  ctrl_open;
  logic                  inject_fill;
  logic                  inject_walk;
  logic                  ext_fire;

  function automatic logic [1:0] next_port(input logic [1:0] port);
    return (port == 2'd2) ? 2'd0 : port + 1'b1;
  endfunction

  // Sources
  assign s0_free = !store_busy_i;
  assign inject_fill = s0_free && mshr_ready_i;
  assign inject_walk = s0_free && !mshr_ready_i && walk_valid_i;
  assign ext_open    = s0_free && !mshr_ready_i && !walk_valid_i && !block_all_i
      && !(s1_q.valid && s1_q.port == PortCtrl && s1_q.req.op == MetaInit);

  // A release can push two frees, so the control port waits for room
  assign ctrl_open = !walker_busy_i && release_room_i
      && !(s1_q.valid && s1_q.port == PortCtrl
           && (s1_q.req.op == MetaFlush || s1_q.req.op == MetaInit || s1_q.req.op == MetaRelease));

  assign port_req[PortHost] = host_req_i;
  assign port_req[PortMig] = mig_req_i;
  assign port_req[PortCtrl] = ctrl_req_i;
  assign port_valid[PortHost] = host_req_i.valid;
  assign port_valid[PortMig] = mig_req_i.valid;
  assign port_valid[PortCtrl] = ctrl_req_i.valid && ctrl_open;

  // Round robin from rr_q, written out per port so that each grant is a
  // single level of logic on the valids
  logic [Ports-1:0] port_grant;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_grant[port] = 1'b0;
      for (int distance = 0; distance < Ports; distance++) begin
        logic others_idle;
        others_idle = 1'b1;
        for (int step = 1; step <= distance; step++) begin
          others_idle &= !port_valid[(port+Ports-step)%Ports];
        end
        port_grant[port] |= port_valid[port] && others_idle
            && (rr_q == 2'((port + Ports - distance) % Ports));
      end
    end
  end

  always_comb begin
    grant = '0;
    for (int port = 0; port < Ports; port++) begin
      if (port_grant[port]) grant = 2'(port);
    end
  end

  // The grant above also selects the request payload, and mapping buffers
  // that load before any ready output could be taken. The readys therefore
  // come from their own copy of the round robin, kept on a one-hot pointer so
  // that synthesis cannot merge the two copies back into one.
  logic [Ports-1:0] rr_onehot_q;
  logic [Ports-1:0] ready_grant;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      ready_grant[port] = 1'b0;
      for (int distance = 0; distance < Ports; distance++) begin
        logic others_idle;
        others_idle = 1'b1;
        for (int step = 1; step <= distance; step++) begin
          others_idle &= !port_valid[(port+Ports-step)%Ports];
        end
        ready_grant[port] |= port_valid[port] && others_idle
            && rr_onehot_q[(port+Ports-distance)%Ports];
      end
    end
  end

  assign grant_valid      = (port_grant != '0);
  assign ext_fire         = ext_open && grant_valid;
  assign host_req_ready_o = ext_open && ready_grant[PortHost];
  assign mig_req_ready_o  = ext_open && ready_grant[PortMig];
  assign ctrl_req_ready_o = ext_open && ready_grant[PortCtrl];
  assign mshr_inject_o    = inject_fill;
  assign walk_accept_o    = inject_walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q        <= '0;
      rr_onehot_q <= Ports'(1);
    end else if (ext_fire) begin
      rr_q        <= next_port(grant);
      rr_onehot_q <= {ready_grant[Ports-2:0], ready_grant[Ports-1]};
    end
  end

  `MTC_ASSERT(ReadyGrantCopy, ready_grant == port_grant, clk_i, rst_ni)
  `MTC_ASSERT(PointerCopy, rr_onehot_q == Ports'(1) << rr_q, clk_i, rst_ni)

  // Set of each port's request. A commit or unlock names its job, and the
  // set is that of the locked page. A job number past a reduced lock table
  // wraps to another entry, which does no harm because stage 1 answers Failed.
  logic [Ports-1:0][SetBits-1:0] port_set;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_set[port] = port_req[port].page[SetBits-1:0];
      if (port_req[port].op == MetaCommit || port_req[port].op == MetaUnlock) begin
        port_set[port] = lock_page_i[LockBits'(port_req[port].commit.job)][SetBits-1:0];
      end
    end
  end

  // Operation into stage 1
  always_comb begin
    op       = '0;
    op.valid = inject_fill || inject_walk || ext_fire;
    if (inject_fill) begin
      op.kind     = PipeFill;
      op.req.page = mshr_ready_page_i;
      op.mshr     = mshr_ready_index_i;
      op.set      = SetW'(mshr_ready_page_i[SetBits-1:0]);
    end else if (inject_walk) begin
      op.kind = PipeWalk;
      op.set  = SetW'(walk_set_i);
      op.way  = walk_way_i;
    end else begin
      op.kind = PipeRequest;
      op.port = meta_port_e'(grant);
      for (int port = 0; port < Ports; port++) begin
        if (port_grant[port]) begin
          op.req = op.req | port_req[port];
          op.set = op.set | SetW'(port_set[port]);
        end
      end
    end
    op.entry_addr = entry_addr(cfg_i.table_base, op.req.page);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q <= op;
    end
  end

  assign read_o     = op.valid;
  assign read_set_o = op.set[SetBits-1:0];

  assign s1_o       = s1_q;

  `MTC_ASSERT(OneRequestPerCycle, $onehot0({host_req_ready_o, mig_req_ready_o, ctrl_req_ready_o,
                                            inject_fill, inject_walk}), clk_i, rst_ni)
endmodule
