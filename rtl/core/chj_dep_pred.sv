// Dependence predictor

module chj_dep_pred
  import chj_bpu_pkg::*;
  import chj_dep_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  mode_e                                        i_mode,
    input  redirect_t                                    i_redirect_pd,
    input  redirect_t                                    i_redirect_ex,
    input  fsn_t        [ NUM_THREADS-1:0]               i_tail_fsn,
    input  walk_t                                        i_walk,
    input  tid_t                                         i_cycle_tid,
    input  logic        [ NUM_THREADS-1:0]               i_walk_hold,
    input  flop_clear_t [ NUM_THREADS-1:0]               i_flop_clear,
    input  snoop_t      [ SNOOP_LANES-1:0]               i_snoop,
    input  snoop_chk_t  [ SNOOP_LANES-1:0]               i_snoop_chk,
    input  l2j_rec_t    [RETIRE_LANES-1:0]               i_l2j_rec,
    output launch_rec_t [ SNOOP_LANES-1:0]               o_launch,
    output dep_link_t   [ SNOOP_LANES-1:0][DEP_WAYS-1:0] o_launch_links,
    input  dep_rd_req_t                                  i_rd_req,
    output logic                                         o_rd_grant,
    output dep_link_t   [    DEP_WAYS-1:0]               o_rd_set,
    output logic                                         o_idle,
    output events_t     [ NUM_THREADS-1:0]               o_events
);

  logic         [  SNOOP_LANES-1:0]               p1_valid;
  p1_snoop_t    [  SNOOP_LANES-1:0]               p1;
  logic         [  SNOOP_LANES-1:0]               p1_live;
  dep_request_t [LEARN_SOURCES-1:0]               request;
  dep_link_t    [  SNOOP_LANES-1:0][DEP_WAYS-1:0] launch_links;
  learn_req_t   [  NUM_THREADS-1:0]               head;
  logic         [  NUM_THREADS-1:0]               busy;
  logic         [  NUM_THREADS-1:0]               urgent;
  logic         [  NUM_THREADS-1:0]               pop;
  dep_count_t   [  NUM_THREADS-1:0]               snoops_dropped;
  dep_count_t   [  NUM_THREADS-1:0]               learn_dropped;
  dep_count_t   [  NUM_THREADS-1:0]               learn_filtered;

  // Snoop stage and producer windows
  chj_dep_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_redirect_pd   (i_redirect_pd),
      .i_redirect_ex   (i_redirect_ex),
      .i_tail_fsn      (i_tail_fsn),
      .i_walk          (i_walk),
      .i_walk_hold     (i_walk_hold),
      .i_flop_clear    (i_flop_clear),
      .i_snoop         (i_snoop),
      .i_snoop_chk     (i_snoop_chk),
      .i_l2j_rec       (i_l2j_rec),
      .i_launch_links  (launch_links),
      .o_p1_valid      (p1_valid),
      .o_p1            (p1),
      .o_p1_live       (p1_live),
      .o_request       (request),
      .o_snoops_dropped(snoops_dropped),
      .o_idle          (o_idle)
  );

  // Learning requests and queues
  chj_dep_learn u_learn (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_walk       (i_walk),
      .i_walk_hold  (i_walk_hold),
      .i_flop_clear (i_flop_clear),
      .i_request    (request),
      .i_lane0_links(launch_links[0]),
      .i_pop        (pop),
      .o_head       (head),
      .o_busy       (busy),
      .o_urgent     (urgent),
      .o_dropped    (learn_dropped),
      .o_filtered   (learn_filtered)
  );

  // Link table, launch reads and the shared port
  chj_dep_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_mode        (i_mode),
      .i_walk        (i_walk),
      .i_cycle_tid   (i_cycle_tid),
      .i_walk_hold   (i_walk_hold),
      .i_flop_clear  (i_flop_clear),
      .i_p1_valid    (p1_valid),
      .i_p1          (p1),
      .i_rd_req      (i_rd_req),
      .i_head        (head),
      .i_busy        (busy),
      .i_urgent      (urgent),
      .o_launch_links(launch_links),
      .o_rd_grant    (o_rd_grant),
      .o_rd_set      (o_rd_set),
      .o_pop         (pop)
  );

  // Present the P1 snoops, and their launch reads in P2
  assign o_launch_links = launch_links;

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      o_launch[l].valid = p1_live[l];
      o_launch[l].tid = p1[l].tid;
      o_launch[l].ctx = p1[l].ctx;
      o_launch[l].fsn = p1[l].fsn;
      o_launch[l].pc = p1[l].pc;
      o_launch[l].hash = p1[l].hash;
      o_launch[l].addr = p1[l].addr;
      o_launch[l].value = p1[l].value;
    end
  end

  // Count the P0 drops, the learning drops and the filtered requests
  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].snoops_dropped = event_increment(4'(snoops_dropped[t]));
      o_events[t].learn_dropped  = event_increment(4'(learn_dropped[t]));
      o_events[t].learn_filtered = event_increment(4'(learn_filtered[t]));
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_pop_busy :
    assert property (@(posedge clk) disable iff (!rst_n) !pop[t] || busy[t]);
    a_counts_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(snoops_dropped[t]) <= SNOOP_LANES && 32'(learn_dropped[t]) <= LEARN_SOURCES
        && 32'(learn_filtered[t]) <= LEARN_SOURCES);
  end

  for (genvar l = 0; l < SNOOP_LANES; l++) begin : g_lane_checks
    a_launch_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        !o_launch[l].valid || (p1_valid[l] && !i_walk_hold[p1[l].tid]));
  end

endmodule
