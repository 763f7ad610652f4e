// Property wrapper for the class 0 segment tags of the input port's ordering unit
module rvr_fv_inport_order #(
    parameter integer RADIX = 4,
    parameter integer TURN_COVER = 0
) (
    clk,
    rst_n,
    lnk_version,
    cfg_bank_state,
    cfg_own_group,
    cfg_own_router,
    trk_c0_valid,
    trk_c0_vc,
    trk_c0_version,
    trk_c0_bank,
    trk_c0_same,
    trk_c0_dest,
    trk_c0_drop,
    entries_s1,
    ing_c0_valid,
    ing_c0_vc,
    dep_c0,
    lst_c0_drop_valid_q,
    lst_c0_drop_vc_q,
    lst_c0_launch_s5,
    lst_launch_vc_s5
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"
  `include "rvr_inport_desc.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer CFG_BITS = BANKS * BANK_STATE_BITS + GROUP_IDX_BITS + LOCAL_IDX_BITS;
  localparam [VERSION_BITS-1:0] VERSION_HALF = 1 << (VERSION_BITS - 1);

  // abstract destinations and route table
  localparam integer DEST_BITS = 2;
  localparam integer DESTS = 1 << DEST_BITS;
  localparam integer ENTRY_BITS = 2;
  localparam integer ENTRIES_BITS = BANKS * DESTS * ENTRY_BITS;
  localparam [ENTRY_BITS-1:0] NO_CANDIDATE = 0;

  input wire clk;
  input wire rst_n;
  input wire [VERSION_BITS-1:0] lnk_version;
  input wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state;
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire [LOCAL_IDX_BITS-1:0] cfg_own_router;
  input wire trk_c0_valid;
  input wire [VC_BITS-1:0] trk_c0_vc;
  input wire [VERSION_BITS-1:0] trk_c0_version;
  input wire trk_c0_bank;
  input wire trk_c0_same;
  input wire [DEST_BITS-1:0] trk_c0_dest;
  input wire trk_c0_drop;
  input wire [ENTRIES_BITS-1:0] entries_s1;
  input wire ing_c0_valid;
  input wire [VC_BITS-1:0] ing_c0_vc;
  input wire [VCS*DEP_BITS-1:0] dep_c0;
  input wire lst_c0_drop_valid_q;
  input wire [VC_BITS-1:0] lst_c0_drop_vc_q;
  input wire lst_c0_launch_s5;
  input wire [VC_BITS-1:0] lst_launch_vc_s5;

  wire [SEG_BITS-1:0] ord_tag;
  wire [VCS*SEG_BITS-1:0] ord_segment_q;

  rvr_inport_order #(
      .RADIX(RADIX)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lnk_version        (lnk_version),
      .cfg_bank_state     (cfg_bank_state),
      .cfg_own_group      (cfg_own_group),
      .cfg_own_router     (cfg_own_router),
      .trk_c0_valid       (trk_c0_valid),
      .trk_c0_vc          (trk_c0_vc),
      .trk_c0_version     (trk_c0_version),
      .trk_c0_bank        (trk_c0_bank),
      .trk_c0_same        (trk_c0_same),
      .ord_tag            (ord_tag),
      .ord_segment_q      (ord_segment_q),
      .ing_c0_valid       (ing_c0_valid),
      .ing_c0_vc          (ing_c0_vc),
      .ord_arrived_q      (),
      .dep_c0             (dep_c0),
      .lst_c0_drop_valid_q(lst_c0_drop_valid_q),
      .lst_c0_drop_vc_q   (lst_c0_drop_vc_q),
      .lst_c0_launch_s5   (lst_c0_launch_s5),
      .lst_launch_vc_s5   (lst_launch_vc_s5),
      .ord_gone_q         ()
  );

  function automatic [ENTRY_BITS-1:0] entry_of(input [ENTRIES_BITS-1:0] entries, input bank,
                                               input [DEST_BITS-1:0] dest);
    entry_of = entries[({bank, dest}*ENTRY_BITS)+:ENTRY_BITS];
  endfunction

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // cycles out of reset, counted to three
  reg [1:0] up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= 2'd0;
    else if (up_q != 2'd3) up_q <= up_q + 2'd1;
  end

  // Version and configuration one, two and three cycles back. A decision in cycle n
  // read them in its first route cycle n - 2, and a change "at s1" is one between
  // cycle n - 3 and cycle n - 2. The entries come already in that timing.
  wire [CFG_BITS-1:0] cfg_now = {cfg_bank_state, cfg_own_group, cfg_own_router};
  reg [CFG_BITS-1:0] cfg_d1;
  reg [CFG_BITS-1:0] cfg_d2;
  reg [CFG_BITS-1:0] cfg_d3;
  reg [VERSION_BITS-1:0] ver_d1;
  reg [VERSION_BITS-1:0] ver_d2;
  reg [VERSION_BITS-1:0] ver_d3;
  reg [ENTRIES_BITS-1:0] entries_d1;

  always @(posedge clk) begin
    cfg_d1 <= cfg_now;
    cfg_d2 <= cfg_d1;
    cfg_d3 <= cfg_d2;
    ver_d1 <= lnk_version;
    ver_d2 <= ver_d1;
    ver_d3 <= ver_d2;
    entries_d1 <= entries_s1;
  end

  wire cfg_step_s1 = (cfg_d2 != cfg_d3);
  wire ver_step_s1 = (ver_d2 != ver_d3);
  wire ver_step_s2 = (ver_d1 != ver_d2);
  wire [VERSION_BITS-1:0] ver_rise_s1 = ver_d2 - ver_d3;
  wire [VERSION_BITS-1:0] ver_rise_s2 = ver_d1 - ver_d2;

  // Input contract. The route version is a count that steps at most once a cycle,
  // and the route unit samples it in the first route cycle, two cycles before the
  // result. A result comes only from a header that entered the route unit out of
  // reset, and names one of the 12 VCs.
  always @(*) begin
    if (rst_n && up_q != 2'd0) assume (lnk_version == ver_d1 || lnk_version == ver_d1 + 1'b1);
    if (rst_n && trk_c0_valid) begin
      assume (up_q >= 2'd2);
      assume (trk_c0_vc < VCS);
      assume (trk_c0_version == ver_d2);
    end
  end

  // Abstract tables. The entry of a destination is the port the deterministic choice
  // gives with that bank, or NO_CANDIDATE, which makes the decision a drop. Other
  // drops come from the header and may fall anywhere. An entry is rewritten only
  // while its bank is open, which no decision reads, so it can move only where the
  // version or the configuration moves. The bank check may be skipped, and it calls
  // a forwarded decision bank-free only where the other bank names the same port or
  // finds no candidate.
  wire [ENTRY_BITS-1:0] entry_used = entry_of(entries_s1, trk_c0_bank, trk_c0_dest);
  wire [ENTRY_BITS-1:0] entry_other = entry_of(entries_s1, !trk_c0_bank, trk_c0_dest);

  always @(*) begin
    if (!ver_step_s1 && !cfg_step_s1) assume (entries_s1 == entries_d1);
    if (rst_n && trk_c0_valid && entry_used == NO_CANDIDATE) assume (trk_c0_drop);
    if (rst_n && trk_c0_valid && trk_c0_same && !trk_c0_drop) begin
      assume (entry_other == entry_used || entry_other == NO_CANDIDATE);
    end
  end

  // Helper invariants. Out of reset the unit's configuration pipe fills with the
  // delayed copies, and the delayed versions keep the contract.
  always @(*) begin
    if (rst_n && up_q != 2'd0) assert (dut.cfg_last_q == cfg_d1);
    if (rst_n && up_q >= 2'd2) begin
      assert (dut.cfg_changed_s2 == (cfg_d1 != cfg_d2));
      assert (ver_rise_s2 <= 1);
    end
    if (rst_n && up_q == 2'd3) begin
      assert (dut.cfg_changed_s3 == cfg_step_s1);
      assert (ver_rise_s1 <= 1);
    end
  end

  // Ghost per VC: the tag and version of the previous decision, the bank the segment
  // is bound to, and from the previous decision's first route cycle on, the version
  // steps (held at 128) and any configuration change.
  genvar g;
  genvar d;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_vc
      wire decide = rst_n && trk_c0_valid && trk_c0_vc == g;
      wire [SEG_BITS-1:0] segment = ord_segment_q[g*SEG_BITS+:SEG_BITS];
      reg seen_q;
      reg [SEG_BITS-1:0] tag_q;
      reg [VERSION_BITS-1:0] version_q;
      reg bound_q;
      reg bank_q;
      reg [VERSION_BITS-1:0] moved_q;
      reg cfg_q;

      wire [VERSION_BITS-1:0] moved = moved_q + {{(VERSION_BITS - 1) {1'b0}}, ver_step_s1};
      wire new_version = (trk_c0_version != version_q);
      wire new_turn = (moved >= VERSION_HALF);
      wire new_bank = !trk_c0_same && bound_q && trk_c0_bank != bank_q;
      wire new_cfg = cfg_q || cfg_step_s1;
      wire cause = new_version || new_turn || new_bank || new_cfg;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) seen_q <= 1'b0;
        else if (decide) seen_q <= 1'b1;
      end

      always @(posedge clk) begin
        if (decide) begin
          tag_q <= ord_tag;
          version_q <= trk_c0_version;
          moved_q <= {VERSION_BITS{1'b0}};
          cfg_q <= 1'b0;
        end else begin
          moved_q <= new_turn ? VERSION_HALF : moved;
          cfg_q   <= new_cfg;
        end
      end

      // a new or unbound segment takes the binding of the decision
      always @(posedge clk) begin
        if (decide && (!seen_q || cause || !bound_q)) begin
          bound_q <= !trk_c0_same;
          bank_q  <= trk_c0_bank;
        end
      end

      // segment before the cycle, and the decision of that cycle
      reg [SEG_BITS-1:0] segment_d1;
      reg [SEG_BITS-1:0] tag_d1;
      reg decide_d1;

      always @(posedge clk) begin
        segment_d1 <= segment;
        tag_d1 <= ord_tag;
        decide_d1 <= decide;
      end

      // same tag exactly when the route state cannot have moved
      always @(*) begin
        if (rst_n && decide && seen_q) begin
          assert ((ord_tag == tag_q) == !cause);
          assert (ord_tag == tag_q + {{(SEG_BITS - 1) {1'b0}}, cause});
        end
      end

      // segment steps by one at a new tag and holds otherwise
      always @(*) begin
        if (rst_n && up_q != 2'd0) begin
          if (decide_d1) begin
            assert (tag_d1 == segment_d1 || tag_d1 == segment_d1 + 1'b1);
            assert (segment == tag_d1);
          end else begin
            assert (segment == segment_d1);
          end
        end
      end

      // Helper invariants. The guard holds a change from the window so far, or a
      // version that has moved half a turn by the cycle before this one. The unit's
      // binding is the ghost's, and a VC starts unbound out of reset.
      always @(*) begin
        if (rst_n && up_q != 2'd0 && !seen_q) assert (!dut.g_vc[g].u_vc.ord_bound_q);
        if (rst_n && seen_q) begin
          assert (up_q == 2'd3);
          assert (segment == tag_q);
          assert (dut.g_vc[g].u_vc.ord_version_q == version_q);
          assert (dut.g_vc[g].u_vc.ord_bound_q == bound_q);
          if (bound_q) assert (dut.g_vc[g].u_vc.ord_bank_q == bank_q);
          assert (moved_q <= VERSION_HALF);
          if (moved_q != VERSION_HALF) assert (ver_d3 - version_q == moved_q);
          assert (dut.g_vc[g].u_vc.ord_guard_q ==
                  (cfg_q || moved_q + ver_step_s1 + ver_step_s2 >= VERSION_HALF));
        end
      end

      // Reachability. A decision of a VC with a previous decision keeps its tag, and
      // takes a new one for each cause alone.
      wire alone = decide && seen_q;

      always @(*) begin
        if (rst_n && TURN_COVER == 0) begin
          cover (alone && !cause);
          cover (alone && new_version && !new_turn && !new_bank && !new_cfg);
          cover (alone && new_bank && !new_version && !new_turn && !new_cfg);
          cover (alone && cfg_step_s1 && !cfg_q && !new_version && !new_turn && !new_bank);
          cover (alone && cfg_q && !cfg_step_s1 && !new_version && !new_turn && !new_bank);
        end
      end

      // Ghost per VC and destination: the tag, bank, check result and entry of the
      // last forwarded decision for it, and whether the VC has since made a decision
      // with another tag. A tag comes round again after 4,096 steps, and the list
      // manager's sticky bit never lets packets that far apart share the switch, so
      // a tag that comes back after other tags does not count as the same segment.
      for (d = 0; d < DESTS; d = d + 1) begin : g_dest
        wire decide_here = decide && trk_c0_dest == d;
        wire forward_here = decide_here && !trk_c0_drop;
        reg dest_seen_q;
        reg [SEG_BITS-1:0] dest_tag_q;
        reg dest_bank_q;
        reg dest_same_q;
        reg [ENTRY_BITS-1:0] dest_entry_q;
        reg dest_other_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) dest_seen_q <= 1'b0;
          else if (forward_here) dest_seen_q <= 1'b1;
        end

        always @(posedge clk) begin
          if (forward_here) begin
            dest_tag_q   <= ord_tag;
            dest_bank_q  <= trk_c0_bank;
            dest_same_q  <= trk_c0_same;
            dest_entry_q <= entry_used;
            dest_other_q <= 1'b0;
          end else if (decide && ord_tag != dest_tag_q) begin
            dest_other_q <= 1'b1;
          end
        end

        // two forwarded decisions for one destination in one segment read one entry
        wire pair = forward_here && dest_seen_q && !dest_other_q && ord_tag == dest_tag_q;

        always @(*) begin
          if (pair) assert (entry_used == dest_entry_q);
        end

        // Helper invariants. Until the route state moves, the bank of the last
        // forwarded decision still holds its entry. The other bank holds the same
        // port or none, unless that decision bound the segment to its own bank.
        wire other_bank_kept = entry_of(
            entries_d1, !dest_bank_q, d
        ) == dest_entry_q || entry_of(
            entries_d1, !dest_bank_q, d
        ) == NO_CANDIDATE;

        always @(*) begin
          if (rst_n && dest_seen_q && !dest_other_q) begin
            assert (seen_q);
            assert (segment == dest_tag_q);
            assert (dest_entry_q != NO_CANDIDATE);
            if (moved_q == 0 && !cfg_q) begin
              assert (entry_of(entries_d1, dest_bank_q, d) == dest_entry_q);
              assert (other_bank_kept || (bound_q && bank_q == dest_bank_q));
            end
          end
        end
      end
    end
  endgenerate

  // Pairs of one destination across both banks in one segment, bank-free then
  // bank-bound and the other way round, a drop for a bank without a candidate that
  // keeps the segment, and the step that keeps apart two decisions whose entries
  // differ. They are covered on VC 0 for destination 0 and on VC 11 for destination
  // 3, because every VC has the same logic and each cover costs seconds.
  generate
    for (g = 0; g < VCS; g = g + VCS - 1) begin : g_pair
      localparam integer DEST = (g == 0) ? 0 : DESTS - 1;
      wire first_same = g_vc[g].g_dest[DEST].dest_same_q;
      wire later = g_vc[g].g_dest[DEST].dest_seen_q && !g_vc[g].g_dest[DEST].dest_other_q;
      wire across = g_vc[g].g_dest[DEST].decide_here && later &&
          trk_c0_bank != g_vc[g].g_dest[DEST].dest_bank_q;

      always @(*) begin
        if (rst_n && TURN_COVER == 0) begin
          cover (g_vc[g].g_dest[DEST].pair && trk_c0_bank != g_vc[g].g_dest[DEST].dest_bank_q &&
                 first_same && !trk_c0_same);
          cover (g_vc[g].g_dest[DEST].pair && trk_c0_bank != g_vc[g].g_dest[DEST].dest_bank_q &&
                 !first_same && trk_c0_same);
          cover (across && entry_used == NO_CANDIDATE && trk_c0_same &&
                 ord_tag == g_vc[g].g_dest[DEST].dest_tag_q);
          cover (across && !trk_c0_drop && entry_used != g_vc[g].g_dest[DEST].dest_entry_q &&
                 !g_vc[g].new_version && !g_vc[g].new_turn && !g_vc[g].new_cfg);
        end
      end
    end
  endgenerate

  // Causes of one kind alone on VC 11: a bank state, OWN_ID group and OWN_ID router
  // change at s1, and a whole turn of the version. The turn is 259 steps deep, so
  // its cover runs alone with TURN_COVER set.
  wire [CFG_BITS-1:0] cfg_diff_s1 = cfg_d2 ^ cfg_d3;
  wire [LOCAL_IDX_BITS-1:0] router_diff = cfg_diff_s1[LOCAL_IDX_BITS-1:0];
  wire [GROUP_IDX_BITS-1:0] group_diff = cfg_diff_s1[LOCAL_IDX_BITS+:GROUP_IDX_BITS];
  wire [BANKS*BANK_STATE_BITS-1:0] state_diff = cfg_diff_s1[CFG_BITS-1-:BANKS*BANK_STATE_BITS];
  wire last_alone = g_vc[VCS-1].alone && !g_vc[VCS-1].new_version && !g_vc[VCS-1].new_bank &&
      !g_vc[VCS-1].cfg_q;

  always @(*) begin
    if (rst_n && TURN_COVER == 0) begin
      cover (last_alone && !g_vc[VCS-1].new_turn && state_diff != 0 && group_diff == 0 &&
             router_diff == 0);
      cover (last_alone && !g_vc[VCS-1].new_turn && state_diff == 0 && group_diff != 0 &&
             router_diff == 0);
      cover (last_alone && !g_vc[VCS-1].new_turn && state_diff == 0 && group_diff == 0 &&
             router_diff != 0);
    end
    if (rst_n && TURN_COVER != 0) cover (last_alone && g_vc[VCS-1].new_turn && !cfg_step_s1);
  end

endmodule
