// =============================================================================
// ccd_model_tb.sv
// Self-test of the reference model on hand-computed maps
// =============================================================================

module ccd_model_tb;

  import ccd_pkg::*;
  import ccd_model_pkg::*;

  int soak_frames;
  int seed;
  int cuts;
  int replays;
  int seen_quiet;
  int seen_split;
  int seen_region;
  int seen_surplus;

  ccd_model model;

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic string check_context();
    return "";
  endfunction

  `include "ccd_unit_check.svh"

  function automatic grant_rec_t grant(int port, int profile, int tcont, int alloc_id, int start,
                                       int size, bit first);
    grant_rec_t rec;
    rec          = '0;
    rec.kind     = GRANT_ALLOC;
    rec.port     = PORT_W'(port);
    rec.profile  = PROFILE_W'(profile);
    rec.tcont    = TCONT_W'(tcont);
    rec.alloc_id = ALLOC_ID_W'(alloc_id);
    rec.start    = WORD_W'(start);
    rec.size     = WORD_W'(size);
    rec.first    = first;
    return rec;
  endfunction

  function automatic grant_rec_t empty_map(int port);
    grant_rec_t rec;
    rec      = '0;
    rec.kind = GRANT_EMPTY;
    rec.port = PORT_W'(port);
    return rec;
  endfunction

  function automatic string show(grant_rec_t rec);
    return $sformatf(
        "kind %0d port %0d profile %0d tcont %0d alloc %0d start %0d size %0d first %0d",
        rec.kind,
        rec.port,
        rec.profile,
        rec.tcont,
        rec.alloc_id,
        rec.start,
        rec.size,
        rec.first
    );
  endfunction

  function automatic void check_map(string name, int port, int frame, grant_rec_t expected[$]);
    grant_rec_t got       [$];
    int         got_frame;
    model.predicted_map(port, got, got_frame);
    check(got_frame == frame, $sformatf("%s: map of frame %0d, expected %0d", name, got_frame, frame
          ));
    check(got.size() == expected.size(), $sformatf(
          "%s: %0d records, expected %0d", name, got.size(), expected.size()));
    foreach (expected[n]) begin
      if (n >= got.size()) break;
      check(got[n] == expected[n], $sformatf(
            "%s: record %0d is %s, expected %s", name, n, show(got[n]), show(expected[n])));
    end
  endfunction

  // ===========================================================================
  // Table writes
  // ===========================================================================

  function automatic result_e put(int port, table_e tbl, int index, logic [31:0] d0,
                                  logic [31:0] d1 = '0, logic [31:0] d2 = '0, logic [31:0] d3 = '0);
    logic [31:0] data[4];
    data[0] = d0;
    data[1] = d1;
    data[2] = d2;
    data[3] = d3;
    return model.ind_write(port, int'(tbl), index, data);
  endfunction

  function automatic void put_ok(int port, table_e tbl, int index, logic [31:0] d0,
                                 logic [31:0] d1 = '0, logic [31:0] d2 = '0, logic [31:0] d3 = '0);
    result_e res;
    res = put(port, tbl, index, d0, d1, d2, d3);
    check(res == RESULT_OK, $sformatf(
          "write of table %0d index %0d refused with %s", tbl, index, res.name()));
  endfunction

  function automatic void put_tcont(int port, int index, int fixed, int assured, int nonassured,
                                    int besteffort, int alloc_id, int onu, int tenant,
                                    bit reporting, int weight_na = 1, int weight_be = 1);
    put_ok(port, TABLE_TCONT, index, {16'(assured), 16'(fixed)}, {16'(besteffort), 16'(nonassured)},
           {4'd0, reporting, 1'b1, 4'(tenant), 8'(onu), 14'(alloc_id)}, {
           18'd0, 6'(weight_be - 1), 2'd0, 6'(weight_na - 1)});
  endfunction

  function automatic void put_tenant(int port, int index, int weight, int min_rate, int max_rate);
    put_ok(port, TABLE_TENANT, index, {18'd0, 6'(weight - 1), 8'd1}, {16'(max_rate), 16'(min_rate)
           });
  endfunction

  function automatic void put_placement(int port, int index, int start, int words, int tcont,
                                        bit cooperative, int period_log, int phase);
    put_ok(port, TABLE_PLACEMENT, index, {16'(words), 16'(start)}, {
           5'd0, 3'(period_log), 6'd0, cooperative, 1'b1, 6'd0, 10'(tcont)}, {24'd0, 8'(phase)});
  endfunction

  function automatic void commit(int port);
    result_e res;
    res = model.command(port, CMD_COMMIT, model.frame_count(port));
    check(res == RESULT_OK, $sformatf("commit of port %0d refused with %s", port, res.name()));
  endfunction

  function automatic void fresh();
    model.reset();
    model.init_done();
  endfunction

  function automatic logic [63:0] occupancy(int tcont, int frame, int words);
    report_rec_t rec;
    rec       = '0;
    rec.kind  = 4'(KIND_OCCUPANCY);
    rec.frame = 16'(frame);
    rec.tcont = 12'(tcont);
    rec.value = 24'(words);
    return rec;
  endfunction

  function automatic logic [63:0] hint_record(int tcont, int frame, int words);
    hint_rec_t rec;
    rec       = '0;
    rec.kind  = 4'(KIND_HINT);
    rec.frame = 16'(frame);
    rec.tcont = 12'(tcont);
    rec.words = 16'(words);
    return rec;
  endfunction

  // ===========================================================================
  // Case 1: one fixed T-CONT
  // ===========================================================================

  // Profile 0 has an overhead of 4.  Build 1 flips the commit and maps frame
  // 2: the burst starts at word 0 with its overhead, so the allocation starts
  // at word 4 with 100 words and first set.
  function automatic void case_one_fixed();
    grant_rec_t expected[$];
    fresh();
    put_ok(3, TABLE_PROFILE, 0, 32'd4);
    put_tenant(3, 0, 1, 0, 0);
    put_tcont(3, 0, 100, 0, 0, 0, 77, 0, 0, 1'b1);
    commit(3);
    model.sync(3);
    model.copy_done(3);
    expected.push_back(grant(3, 0, 0, 77, 4, 100, 1'b1));
    check_map("one fixed", 3, 2, expected);
    check(model.guaranteed_words(3, 0) == 100, "one fixed: guaranteed words");
    check(model.hmax(3) == 4, "one fixed: HMAX");
    check((model.irq_status() & (1 << IRQ_COMMIT_DONE)) != 0, "one fixed: COMMIT_DONE not raised");
  endfunction

  // ===========================================================================
  // Case 2: two ONUs
  // ===========================================================================

  // ONU 3 has profile 1 (overhead 10) and ONU 7 profile 2 (overhead 6).
  // T-CONTs 2 and 9 sit on ONU 3, T-CONT 5 on ONU 7.  The pass creates the
  // allocations in the order 2, 5, 9, and ONU 3 packs first as one burst:
  // overhead 0..9, T-CONT 2 at 10 (48 words), T-CONT 9 at 58 (32 words).
  // ONU 7 follows at 90 with overhead 90..95 and T-CONT 5 at 96 (64 words).
  function automatic void case_two_onus();
    grant_rec_t expected[$];
    fresh();
    put_ok(0, TABLE_PROFILE, 1, 32'd10);
    put_ok(0, TABLE_PROFILE, 2, 32'd6);
    put_ok(0, TABLE_ONU, 3, 32'd1);
    put_ok(0, TABLE_ONU, 7, 32'd2);
    put_tenant(0, 0, 1, 0, 0);
    put_tcont(0, 2, 48, 0, 0, 0, 102, 3, 0, 1'b1);
    put_tcont(0, 5, 64, 0, 0, 0, 105, 7, 0, 1'b1);
    put_tcont(0, 9, 32, 0, 0, 0, 109, 3, 0, 1'b1);
    commit(0);
    model.sync(0);
    expected.push_back(grant(0, 1, 2, 102, 10, 48, 1'b1));
    expected.push_back(grant(0, 1, 9, 109, 58, 32, 1'b0));
    expected.push_back(grant(0, 2, 5, 105, 96, 64, 1'b1));
    check_map("two ONUs", 0, 2, expected);
  endfunction

  // ===========================================================================
  // Case 3: split around a placement
  // ===========================================================================

  // Every profile has overhead 4, so HMAX is 4.  Placement 0 serves T-CONT 20
  // (ONU 1) at word 200 with 100 words, a region of [196, 300).  T-CONT 10 on
  // ONU 0 has 300 fixed words.  The burst of ONU 0 does not fit prior_map word
  // 196: after the overhead at 0..3 the room is 192, p = min(192, 300 - 16)
  // = 192, so 192 words go at word 4.  The region record follows at 200, and
  // the remaining 108 words form a new burst at 300: overhead 300..303 and
  // the piece at 304.
  function automatic void case_split();
    grant_rec_t expected[$];
    fresh();
    for (int j = 0; j < PROFILES; j++) put_ok(1, TABLE_PROFILE, j, 32'd4);
    put_tenant(1, 0, 1, 0, 0);
    put_tcont(1, 10, 300, 0, 0, 0, 310, 0, 0, 1'b1);
    put_tcont(1, 20, 0, 0, 0, 0, 320, 1, 0, 1'b1);
    put_placement(1, 0, 200, 100, 20, 1'b0, 0, 0);
    commit(1);
    model.sync(1);
    expected.push_back(grant(1, 0, 10, 310, 4, 192, 1'b1));
    expected.push_back(grant(1, 0, 20, 320, 200, 100, 1'b1));
    expected.push_back(grant(1, 0, 10, 310, 304, 108, 1'b1));
    check_map("split", 1, 2, expected);
  endfunction

  // ===========================================================================
  // Case 4: weight 64 against weight 1
  // ===========================================================================

  // All overheads are zero.  T-CONT 100 (tenant 2, ONU 2) holds 38,000 fixed
  // words, which leaves C0 = 880.  T-CONT 0 (tenant 0, weight 64, ONU 0) and
  // T-CONT 1 (tenant 1, weight 1, ONU 1) report 5,000 words in frame 2, which
  // build 3 uses; best-effort 5,000 gives each a surplus demand of 5,000.
  //
  // Both tenants start at S = V = 0, grain 64.  INC(64, 64) = 4,096,
  // INC(64, 1) = 262,144 and INC(64, 65) = 64 * 16,132 >> 8 = 4,033.
  // Dispatch 1 goes to tenant 0 (F = 4,096 against 262,144): S0 = 4,096,
  // V = 4,033.  Dispatch 2 goes to tenant 1, the only one with S <= V:
  // S1 = 262,144, V = 8,066.  From then on S0 stays below V and tenant 1
  // stays far ahead, so tenant 0 takes eleven more grains (C falls to 48)
  // and a last dispatch of 48 words.  Tenant 0 gets 816 words, tenant 1 64.
  // Packing by ONU: T-CONT 0 at 0 (816), T-CONT 1 at 816 (64), T-CONT 100 at
  // 880 (38,000), ending at word 38,879.
  function automatic void case_weights();
    grant_rec_t expected[$];
    fresh();
    put_tenant(2, 0, 64, 0, 65535);
    put_tenant(2, 1, 1, 0, 65535);
    put_tenant(2, 2, 1, 0, 0);
    put_tcont(2, 0, 0, 0, 0, 5000, 500, 0, 0, 1'b1);
    put_tcont(2, 1, 0, 0, 0, 5000, 501, 1, 1, 1'b1);
    put_tcont(2, 100, 38000, 0, 0, 0, 600, 2, 2, 1'b1);
    commit(2);
    model.sync(2);
    model.copy_done(2);
    model.sync(2);
    // stamped 2, after the move of T-CONT 1 in build 1 (m = 2)
    model.report(2, occupancy(0, 2, 5000), model.frame_count(2));
    model.report(2, occupancy(1, 2, 5000), model.frame_count(2));
    model.sync(2);
    expected.push_back(grant(2, 0, 0, 500, 0, 816, 1'b1));
    expected.push_back(grant(2, 0, 1, 501, 816, 64, 1'b1));
    expected.push_back(grant(2, 0, 100, 600, 880, 38000, 1'b1));
    check_map("weights", 2, 4, expected);
    check(model.surplus_words(2, 0) == 816, $sformatf(
          "weights: tenant 0 surplus %0d", model.surplus_words(2, 0)));
    check(model.surplus_words(2, 1) == 64, $sformatf(
          "weights: tenant 1 surplus %0d", model.surplus_words(2, 1)));
    check(model.demand_bound(2, 0) == 5000, "weights: demand bound of T-CONT 0");
  endfunction

  // ===========================================================================
  // Case 4c: rounds of two T-CONTs in one tenant
  // ===========================================================================

  // All overheads are zero and T-CONT 100 (tenant 2, ONU 2) again leaves
  // C0 = 880.  Tenant 0 holds T-CONT 0 (weight_be 3) and T-CONT 1 (weight_be
  // 1), both on ONU 0 with 5,000 words of best-effort demand; max_alloc is
  // 128, so rounds are 128 words.  Build 1 inserts T-CONT 0 into the ready
  // calendar with f = INC(128, 3) = 174,762 and T-CONT 1 with f = 524,288.
  //
  // The dispatch limit is D = min(64, max(32, 64 - 15)) = 49, so a round is
  // dispatched as 49, 49 and 30 words.  INC(q, 4) = 1,024 q, so v[0] still
  // grows by 131,072 a round, and every take and look-ahead falls at a round
  // end.  The first dispatch takes T-CONT 0 and selects T-CONT 1 as next.  A T-CONT that
  // stays starts its next round at its finish tag.  Rounds in order:
  //
  //  1. T-CONT 0, v = 131,072.  s = 174,762 > v, so it goes to the wait
  //     calendar (base 131,072) and T-CONT 1 is taken.  The key 174,762 of
  //     the wait head is after v, so the look-ahead finds no next.
  //  2. T-CONT 1, v = 262,144.  s = 524,288 > v joins bucket 8 of the wait
  //     calendar.  Selection moves T-CONT 0 to the ready calendar
  //     (f = 349,524), stops at T-CONT 1 and takes T-CONT 0.
  //  3. T-CONT 0, v = 393,216.  s = 349,524 is before v and there is no
  //     next, so it continues with f = 524,286.
  //  4. T-CONT 0, v = 524,288.  s = 524,286 is still before v, so it
  //     continues again.  The look-ahead of the new round moves T-CONT 1
  //     (key 524,288) to the ready calendar and makes it next.
  //  5. T-CONT 0, v = 655,360.  s = 699,048 > v goes to the wait calendar
  //     and T-CONT 1 is taken.
  //  6. T-CONT 1, v = 786,432.  s = 1,048,576 goes to the wait calendar,
  //     and T-CONT 0 (key 699,048) moves with f = 873,810 and is taken.
  //  7. T-CONT 0 takes 49 and 49 words.  C is then 14, below 16, so the
  //     phase ends and 14 words stay unused.
  //
  // T-CONT 0 gets 610 words and T-CONT 1 256, one burst of ONU 0 in creation
  // order, and T-CONT 100 starts at 866.
  function automatic void case_rounds();
    grant_rec_t expected[$];
    fresh();
    put_ok(3, TABLE_PORT, 0, {16'd128, 16'd64}, {16'd0, 8'd4, 8'd16});
    put_tenant(3, 0, 1, 0, 65535);
    put_tenant(3, 2, 1, 0, 0);
    put_tcont(3, 0, 0, 0, 0, 5000, 900, 0, 0, 1'b1, 1, 3);
    put_tcont(3, 1, 0, 0, 0, 5000, 901, 0, 0, 1'b1, 1, 1);
    put_tcont(3, 100, 38000, 0, 0, 0, 902, 2, 2, 1'b1);
    model.report(3, occupancy(0, 0, 5000), model.frame_count(3));
    model.report(3, occupancy(1, 0, 5000), model.frame_count(3));
    commit(3);
    model.sync(3);
    expected.push_back(grant(3, 0, 0, 900, 0, 610, 1'b1));
    expected.push_back(grant(3, 0, 1, 901, 610, 256, 1'b0));
    expected.push_back(grant(3, 0, 100, 902, 866, 38000, 1'b1));
    check_map("rounds", 3, 2, expected);
    check(model.tcont_surplus(3, 0) == 610 && model.tcont_surplus(3, 1) == 256,
          "rounds: surplus of the T-CONTs");
  endfunction

  // ===========================================================================
  // Case 4d: weight 64 against weight 1 in one tenant
  // ===========================================================================

  // The set-up of case 4c with weight_be 64 for T-CONT 0 and 1 for T-CONT 1,
  // and T-CONT 100 holding 37,344 fixed words, so C0 = 1,536 is twelve
  // rounds of 128 words.  W[0] = 65, so a round moves v[0] by
  // 2 * INC(64, 65) = 8,066 and the tags of T-CONT 0 by INC(128, 64) =
  // 8,192.  T-CONT 1 moves by INC(128, 1) = 524,288.
  //
  //  1. T-CONT 0 (ready head), next T-CONT 1.  v = 8,066, s = 8,192 > v, so
  //     T-CONT 0 goes to the wait calendar (base 0) and T-CONT 1 is taken.
  //     The key 8,192 is after v, so the look-ahead finds no next.
  //  2. T-CONT 1, v = 16,132.  s = 524,288 goes to bucket 8 of the wait
  //     calendar.  T-CONT 0 moves to the ready calendar (f = 16,384), the
  //     wait base moves on to 524,288, and T-CONT 0 is taken.
  //  3. T-CONT 0, v = 24,198.  s = 16,384 is before v and there is no
  //     next, so it continues.
  //
  // From round 3 on, T-CONT 0 ends round n with s = 8,192 * (n - 1) and
  // v = 8,066 * n, so s stays before v up to round 65 and T-CONT 0
  // continues through round 12.  The look-ahead never reaches the key
  // 524,288 of T-CONT 1.  T-CONT 0 gets eleven rounds (1,408 words) and
  // T-CONT 1 one (128).
  function automatic void case_share_rounds();
    grant_rec_t expected[$];
    fresh();
    put_ok(3, TABLE_PORT, 0, {16'd128, 16'd64}, {16'd0, 8'd4, 8'd16});
    put_tenant(3, 0, 1, 0, 65535);
    put_tenant(3, 2, 1, 0, 0);
    put_tcont(3, 0, 0, 0, 0, 5000, 900, 0, 0, 1'b1, 1, 64);
    put_tcont(3, 1, 0, 0, 0, 5000, 901, 0, 0, 1'b1, 1, 1);
    put_tcont(3, 100, 37344, 0, 0, 0, 902, 2, 2, 1'b1);
    model.report(3, occupancy(0, 0, 5000), model.frame_count(3));
    model.report(3, occupancy(1, 0, 5000), model.frame_count(3));
    commit(3);
    model.sync(3);
    expected.push_back(grant(3, 0, 0, 900, 0, 1408, 1'b1));
    expected.push_back(grant(3, 0, 1, 901, 1408, 128, 1'b0));
    expected.push_back(grant(3, 0, 100, 902, 1536, 37344, 1'b1));
    check_map("share rounds", 3, 2, expected);
    check(model.tcont_surplus(3, 0) == 1408 && model.tcont_surplus(3, 1) == 128,
          "share rounds: surplus of the T-CONTs");
  endfunction

  // ===========================================================================
  // Share of a weight-64 T-CONT over a whole frame
  // ===========================================================================

  // With no fixed load a frame holds about 300 rounds of 128 words.  Fair
  // queuing at weights 64 and 1 gives T-CONT 1 about one round in 65, and
  // the check allows twice that.  As in case 4d, T-CONT 1 gets its first
  // round and then one more each time v[0] passes a multiple of its round
  // increment of 524,288, which is five rounds in the frame.
  function automatic void case_share_frame();
    int words_heavy;
    int words_light;
    fresh();
    put_ok(3, TABLE_PORT, 0, {16'd128, 16'd64}, {16'd0, 8'd4, 8'd16});
    put_tenant(3, 0, 1, 0, 65535);
    put_tcont(3, 0, 0, 0, 0, 40000, 900, 0, 0, 1'b1, 1, 64);
    put_tcont(3, 1, 0, 0, 0, 40000, 901, 0, 0, 1'b1, 1, 1);
    model.report(3, occupancy(0, 0, 40000), model.frame_count(3));
    model.report(3, occupancy(1, 0, 40000), model.frame_count(3));
    commit(3);
    model.sync(3);
    words_heavy = model.tcont_surplus(3, 0);
    words_light = model.tcont_surplus(3, 1);
    $display("share: weight 64 got %0d words, weight 1 got %0d", words_heavy, words_light);
    check(words_heavy + words_light > 38000, "share: frame not filled");
    check(words_heavy >= 32 * words_light, $sformatf(
          "share: weight 64 got %0d words against %0d", words_heavy, words_light));
  endfunction

  // ===========================================================================
  // Case 4e: overflow list of the ready calendar
  // ===========================================================================

  // One tenant, overheads zero, max_alloc 2,048.  Each T-CONT asks for
  // exactly one round, so it leaves the scheduler when the round ends.
  //
  //   T-CONT 0  weight 64, 1,000 words  f = INC(1000, 64) = 64,000
  //   T-CONT 1  weight 4,    650 words  f = INC(650, 4)   = 665,600
  //   T-CONT 2  weight 1,  1,050 words  f = INC(1050, 1)  = 4,300,800
  //
  // T-CONT 0 is inserted first and sets cb = 0.  T-CONT 1 goes to bucket 10.
  // T-CONT 2 lies in span 1, past the horizon of 4,194,304, so it goes to
  // span list 1.  Taking T-CONT 0 empties bucket 0, and the look-ahead moves
  // cb to bucket 10 (655,360).  T-CONT 1 is next.  When T-CONT 1 is taken no
  // bucket of span 0 is occupied, so cb moves to the start of span 1, the
  // walk files T-CONT 2 into bucket 65 mod 64 = 1, cb moves on to that
  // bucket and T-CONT 2 becomes next.  The allocations are created in the
  // order 0, 1, 2 and packed as one burst of ONU 0.
  function automatic void case_overflow();
    grant_rec_t expected[$];
    fresh();
    put_ok(1, TABLE_PORT, 0, {16'd2048, 16'd64}, {16'd0, 8'd4, 8'd16});
    put_tenant(1, 0, 1, 0, 65535);
    put_tcont(1, 0, 0, 0, 0, 1000, 800, 0, 0, 1'b1, 1, 64);
    put_tcont(1, 1, 0, 0, 0, 650, 801, 0, 0, 1'b1, 1, 4);
    put_tcont(1, 2, 0, 0, 0, 1050, 802, 0, 0, 1'b1, 1, 1);
    model.report(1, occupancy(0, 0, 1000), model.frame_count(1));
    model.report(1, occupancy(1, 0, 650), model.frame_count(1));
    model.report(1, occupancy(2, 0, 1050), model.frame_count(1));
    commit(1);
    model.sync(1);
    expected.push_back(grant(1, 0, 0, 800, 0, 1000, 1'b1));
    expected.push_back(grant(1, 0, 1, 801, 1000, 650, 1'b0));
    expected.push_back(grant(1, 0, 2, 802, 1650, 1050, 1'b0));
    check_map("overflow", 1, 2, expected);
  endfunction

  // ===========================================================================
  // Case 4f: set-aside T-CONT at zero budget
  // ===========================================================================

  // Overheads zero, poll_budget 0.  T-CONT 1 (ONU 0, tenant 0) has 16 fixed
  // words and T-CONTs 2 to 254 (ONU equal to the index, tenant 2 with no
  // surplus) have 16 each, so GN = 254 and B0 = 2.  A quiet window of 64
  // words for frame 2 takes the whole frame as its gap, starts at word 0 and
  // takes the last 2 from the budget.  T-CONT 0 (ONU 0, tenant 0) has no
  // allocation.  Both T-CONTs of tenant 0 report 1,000 words with a
  // best-effort rate of 1,000, so each has a surplus demand of 1,000 and
  // f = INC(1000, 1), in the same bucket with T-CONT 0 first.
  //
  // Build 1: the first take selects T-CONT 0, which is set aside because B
  // is zero, and then T-CONT 1, which holds its fixed allocation.  It gets
  // all 1,000 words in one round and leaves, the tenant finds no other
  // T-CONT and sits out.  Map of frame 2: the window at 0, T-CONT 1 at 64
  // with 1,016 words, then T-CONTs 2 to 254 at 1,080 + 16 * (i - 2).
  //
  // Build 2: T-CONT 0 returned with its tags at the end of the phase and
  // still wants 1,000 words, and T-CONT 1 was charged its 1,016 words.  B0
  // = 2 with no window, so T-CONT 0 gets its allocation behind the fixed
  // one of T-CONT 1 in ONU 0.  Map of frame 3: T-CONT 1 at 0 (16), T-CONT 0
  // at 16 (1,000), then T-CONTs 2 to 254 from 1,016.
  function automatic void case_aside();
    grant_rec_t expected[$];
    grant_rec_t quiet;
    fresh();
    put_ok(4, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd0, 8'd16});
    put_tenant(4, 0, 1, 0, 65535);
    put_tenant(4, 2, 1, 0, 0);
    put_tcont(4, 0, 0, 0, 0, 1000, 700, 0, 0, 1'b1);
    put_tcont(4, 1, 16, 0, 0, 1000, 701, 0, 0, 1'b1);
    for (int i = 2; i < 255; i++) put_tcont(4, i, 16, 0, 0, 0, 700 + i, i, 2, 1'b1);
    model.report(4, occupancy(0, 0, 1000), model.frame_count(4));
    model.report(4, occupancy(1, 0, 1000), model.frame_count(4));
    model.qw_set(2, 64, 99);
    check(model.command(4, CMD_QUIET, model.frame_count(4)) == RESULT_OK,
          "aside: quiet request refused");
    commit(4);
    model.sync(4);
    model.copy_done(4);
    quiet          = '0;
    quiet.kind     = GRANT_QUIET;
    quiet.port     = 3'd4;
    quiet.alloc_id = 14'd99;
    quiet.start    = 16'd0;
    quiet.size     = 16'd64;
    expected.push_back(quiet);
    expected.push_back(grant(4, 0, 1, 701, 64, 1016, 1'b1));
    for (int i = 2; i < 255; i++) begin
      expected.push_back(grant(4, 0, i, 700 + i, 1080 + 16 * (i - 2), 16, 1'b1));
    end
    check_map("aside, build 1", 4, 2, expected);
    check(model.budget(4) == 0, $sformatf("aside: budget %0d after the window", model.budget(4)));
    check(model.tcont_surplus(4, 0) == 0 && model.tcont_surplus(4, 1) == 1000,
          "aside: surplus of the T-CONTs in build 1");

    model.sync(4);
    expected.delete();
    expected.push_back(grant(4, 0, 1, 701, 0, 16, 1'b1));
    expected.push_back(grant(4, 0, 0, 700, 16, 1000, 1'b0));
    for (int i = 2; i < 255; i++) begin
      expected.push_back(grant(4, 0, i, 700 + i, 1016 + 16 * (i - 2), 16, 1'b1));
    end
    check_map("aside, build 2", 4, 3, expected);
    check(model.errors() == 0, "aside: model errors");
  endfunction

  // ===========================================================================
  // Case 4f2: hold at zero budget
  // ===========================================================================

  // The plan of case 4f with T-CONT 255 (ONU 0, tenant 0) added, which has no
  // allocation and reports 2,000 words. Its round is 1,024 words, so its
  // finish tag INC(1024, 1) is behind those of T-CONTs 0 and 1.
  //
  // Build 1: the first take sets T-CONT 0 aside and takes T-CONT 1, whose
  // look-ahead select makes T-CONT 255 the next T-CONT. When T-CONT 1 leaves
  // after its 1,000 words, the budget is zero, the next T-CONT holds no
  // allocation and the calendars are empty, so the tenant sits out at once
  // and keeps T-CONT 255 as its next T-CONT. The map is that of case 4f,
  // with one set-aside and one hold that kept one T-CONT.
  function automatic void case_hold();
    grant_rec_t expected[$];
    grant_rec_t quiet;
    fresh();
    put_ok(4, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd0, 8'd16});
    put_tenant(4, 0, 1, 0, 65535);
    put_tenant(4, 2, 1, 0, 0);
    put_tcont(4, 0, 0, 0, 0, 1000, 700, 0, 0, 1'b1);
    put_tcont(4, 1, 16, 0, 0, 1000, 701, 0, 0, 1'b1);
    for (int i = 2; i < 255; i++) put_tcont(4, i, 16, 0, 0, 0, 700 + i, i, 2, 1'b1);
    put_tcont(4, 255, 0, 0, 0, 2000, 955, 0, 0, 1'b1);
    model.report(4, occupancy(0, 0, 1000), model.frame_count(4));
    model.report(4, occupancy(1, 0, 1000), model.frame_count(4));
    model.report(4, occupancy(255, 0, 2000), model.frame_count(4));
    model.qw_set(2, 64, 99);
    check(model.command(4, CMD_QUIET, model.frame_count(4)) == RESULT_OK,
          "hold: quiet request refused");
    commit(4);
    model.sync(4);
    model.copy_done(4);
    quiet          = '0;
    quiet.kind     = GRANT_QUIET;
    quiet.port     = 3'd4;
    quiet.alloc_id = 14'd99;
    quiet.start    = 16'd0;
    quiet.size     = 16'd64;
    expected.push_back(quiet);
    expected.push_back(grant(4, 0, 1, 701, 64, 1016, 1'b1));
    for (int i = 2; i < 255; i++) begin
      expected.push_back(grant(4, 0, i, 700 + i, 1080 + 16 * (i - 2), 16, 1'b1));
    end
    check_map("hold, build 1", 4, 2, expected);
    check(model.budget(4) == 0, $sformatf("hold: budget %0d after the window", model.budget(4)));
    check(model.tenant_events(4, 0, "aside") == 1,
          $sformatf("hold: %0d set-asides, 1 expected", model.tenant_events(4, 0, "aside")));
    check(model.tenant_events(4, 0, "hold") == 1 && model.events(4, "hold") == 1,
          $sformatf("hold: %0d holds, 1 expected", model.tenant_events(4, 0, "hold")));
    check(model.tenant_events(4, 0, "held") == 1,
          $sformatf("hold: %0d T-CONTs kept, 1 expected", model.tenant_events(4, 0, "held")));
    check(model.tcont_surplus(4, 255) == 0, "hold: T-CONT 255 got surplus words");
    check(model.errors() == 0, "hold: model errors");
  endfunction

  // ===========================================================================
  // Case 4f3: close order of a set-aside and a kept next T-CONT
  // ===========================================================================

  // The plan of case 4f2 with T-CONT 255 reporting 995 words, so its finish
  // tag INC(995, 1) = 4,075,520 falls in bucket 62 with those of T-CONTs 0
  // and 1 (4,096,000), behind them in the list.
  //
  // Build 1 is that of case 4f2. The close puts T-CONT 255, the kept next
  // T-CONT, into the late list of the empty ready calendar, which takes its
  // base from 255's key, and then T-CONT 0, set aside, at the head ahead of
  // it, although 255 has the smaller key. Filed by key, 255 would come first.
  //
  // Build 2: B0 = 2. The take finds T-CONT 0 at the head of the late list
  // and reserves, the look-ahead makes 255 next, and both drain in one
  // round each. Map of frame 3: ONU 0 holds T-CONT 1 at 0 (16), T-CONT 0 at
  // 16 (1,000) and T-CONT 255 at 1,016 (995), then T-CONTs 2 to 254 from
  // 2,011.
  function automatic void case_hold_order();
    grant_rec_t expected[$];
    grant_rec_t quiet;
    int         filed[$];
    int         asides;
    fresh();
    put_ok(4, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd0, 8'd16});
    put_tenant(4, 0, 1, 0, 65535);
    put_tenant(4, 2, 1, 0, 0);
    put_tcont(4, 0, 0, 0, 0, 1000, 700, 0, 0, 1'b1);
    put_tcont(4, 1, 16, 0, 0, 1000, 701, 0, 0, 1'b1);
    for (int i = 2; i < 255; i++) put_tcont(4, i, 16, 0, 0, 0, 700 + i, i, 2, 1'b1);
    put_tcont(4, 255, 0, 0, 0, 1000, 955, 0, 0, 1'b1);
    model.report(4, occupancy(0, 0, 1000), model.frame_count(4));
    model.report(4, occupancy(1, 0, 1000), model.frame_count(4));
    model.report(4, occupancy(255, 0, 995), model.frame_count(4));
    model.qw_set(2, 64, 99);
    check(model.command(4, CMD_QUIET, model.frame_count(4)) == RESULT_OK,
          "hold order: quiet request refused");
    commit(4);
    model.sync(4);
    model.copy_done(4);
    quiet          = '0;
    quiet.kind     = GRANT_QUIET;
    quiet.port     = 3'd4;
    quiet.alloc_id = 14'd99;
    quiet.start    = 16'd0;
    quiet.size     = 16'd64;
    expected.push_back(quiet);
    expected.push_back(grant(4, 0, 1, 701, 64, 1016, 1'b1));
    for (int i = 2; i < 255; i++) begin
      expected.push_back(grant(4, 0, i, 700 + i, 1080 + 16 * (i - 2), 16, 1'b1));
    end
    check_map("hold order, build 1", 4, 2, expected);
    model.tenant_filed(4, 0, filed, asides);
    check(filed.size() == 2 && asides == 1 && filed[0] == 0 && filed[1] == 255,
          $sformatf("hold order: close put back %p with %0d set-asides, expected '{0, 255} with 1",
                    filed, asides));

    model.sync(4);
    expected.delete();
    expected.push_back(grant(4, 0, 1, 701, 0, 16, 1'b1));
    expected.push_back(grant(4, 0, 0, 700, 16, 1000, 1'b0));
    expected.push_back(grant(4, 0, 255, 955, 1016, 995, 1'b0));
    for (int i = 2; i < 255; i++) begin
      expected.push_back(grant(4, 0, i, 700 + i, 2011 + 16 * (i - 2), 16, 1'b1));
    end
    check_map("hold order, build 2", 4, 3, expected);
    check(model.errors() == 0, "hold order: model errors");
  endfunction

  // ===========================================================================
  // Case 4g: move mark
  // ===========================================================================

  // T-CONT 5 (tenant 0, ONU 3, best-effort 1,000) is enabled by build 1,
  // which finds its ONU changed from the reset value 0 and sets m = 2.
  //
  //   build 2  report of frame 1 is before m: stale, demand 0
  //   build 3  report of frame 2 is valid with acc = G(3) = 0, demand 500,
  //            and the map of frame 4 gives it 500 words at word 0
  //   build 4  the flip moves it to ONU 4 and sets m = 5 before the report
  //            of frame 3 is judged, so that report is stale and the map of
  //            frame 5 is empty
  function automatic void case_move();
    grant_rec_t expected[$];
    logic [31:0] data[4];
    fresh();
    put_tenant(1, 0, 1, 0, 65535);
    put_tcont(1, 5, 0, 0, 0, 1000, 55, 3, 0, 1'b1);
    commit(1);
    model.sync(1);
    model.copy_done(1);
    model.report(1, occupancy(5, 1, 500), model.frame_count(1));
    model.sync(1);
    check(model.demand_bound(1, 5) == 0, "move: report before the mark was used");
    model.stats(1, 1'b0, TENANTS, data);
    check(data[2][31:16] == 16'd1, $sformatf("move: %0d stale after build 2", data[2][31:16]));

    model.report(1, occupancy(5, 2, 500), model.frame_count(1));
    model.sync(1);
    check(model.demand_bound(1, 5) == 500, "move: report at the mark was not used");
    expected.push_back(grant(1, 0, 5, 55, 0, 500, 1'b1));
    check_map("move, build 3", 1, 4, expected);

    put_tcont(1, 5, 0, 0, 0, 1000, 55, 4, 0, 1'b1);
    commit(1);
    model.report(1, occupancy(5, 3, 700), model.frame_count(1));
    model.sync(1);
    check(model.demand_bound(1, 5) == 0, "move: report of the moving build was used");
    expected.delete();
    expected.push_back(empty_map(1));
    check_map("move, build 4", 1, 5, expected);
    model.stats(1, 1'b0, TENANTS, data);
    check(data[2][31:16] == 16'd2, $sformatf("move: %0d stale after build 4", data[2][31:16]));
  endfunction

  // ===========================================================================
  // Case 4h: no move mark after reset
  // ===========================================================================

  // Syncs during initialization only count, so the first build is 32,801.
  // T-CONT 0 sits on ONU 0, the reset value, so it has not moved and holds
  // no move mark.  Its report of frame 32,800 is within the history window
  // and is used: 300 words at word 0 of frame 32,802.
  function automatic void case_wrap();
    grant_rec_t expected[$];
    model.reset();
    for (int n = 0; n < 32800; n++) model.sync(2);
    model.init_done();
    put_tenant(2, 0, 1, 0, 65535);
    put_tcont(2, 0, 0, 0, 0, 300, 20, 0, 0, 1'b1);
    model.report(2, occupancy(0, 32800, 300), model.frame_count(2));
    commit(2);
    model.sync(2);
    check(model.demand_bound(2, 0) == 300, "wrap: report after 32,768 frames was stale");
    expected.push_back(grant(2, 0, 0, 20, 0, 300, 1'b1));
    check_map("wrap", 2, 32802, expected);
  endfunction

  // ===========================================================================
  // Case 5: polls
  // ===========================================================================

  // poll_interval 3, poll_budget 2, every overhead 8.  T-CONTs 3 and 7 sit on
  // ONU 4 and T-CONT 900 on ONU 5, all without rates.  Their age is 1, 2, 3
  // in builds 1, 2, 3.  Build 3 visits from 0 and polls T-CONTs 3 and 7 (the
  // budget is then spent, 900 waits), so the map of frame 4 is one burst of
  // ONU 4: T-CONT 3 at 8 and T-CONT 7 at 24, 16 words each.  The visit now
  // starts at 8, so build 4 polls T-CONT 900 (age 4) at word 8 of frame 5,
  // while 3 and 7 were granted in frame 4 and have age 0.  Build 5 polls
  // nothing and the map of frame 6 is empty.
  function automatic void case_polls();
    grant_rec_t expected[$];
    fresh();
    for (int j = 0; j < PROFILES; j++) put_ok(4, TABLE_PROFILE, j, 32'd8);
    put_ok(4, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd2, 8'd3});
    put_tenant(4, 0, 1, 0, 0);
    put_tcont(4, 3, 0, 0, 0, 0, 13, 4, 0, 1'b1);
    put_tcont(4, 7, 0, 0, 0, 0, 17, 4, 0, 1'b1);
    put_tcont(4, 900, 0, 0, 0, 0, 1900, 5, 0, 1'b1);
    commit(4);
    model.sync(4);
    expected.push_back(empty_map(4));
    check_map("polls, build 1", 4, 2, expected);
    model.sync(4);
    check_map("polls, build 2", 4, 3, expected);
    model.sync(4);
    expected.delete();
    expected.push_back(grant(4, 0, 3, 13, 8, 16, 1'b1));
    expected.push_back(grant(4, 0, 7, 17, 24, 16, 1'b0));
    check_map("polls, build 3", 4, 4, expected);
    model.sync(4);
    expected.delete();
    expected.push_back(grant(4, 0, 900, 1900, 8, 16, 1'b1));
    check_map("polls, build 4", 4, 5, expected);
    model.sync(4);
    expected.delete();
    expected.push_back(empty_map(4));
    check_map("polls, build 5", 4, 6, expected);
  endfunction

  // ===========================================================================
  // Case 6: quiet window and cooperative placement
  // ===========================================================================

  // Overheads are zero.  Placement 2 is cooperative for T-CONT 40 at word
  // 1,000 with up to 500 words.  A hint of 300 words for frame 3 stamped 1
  // (d = 2) is timely, so build 2 gives the region [1000, 1300).  A quiet
  // window of 2,000 words requested for frame 3 goes to the largest gap,
  // [1300, 38880), at word 1,300.  T-CONT 41 (fixed 64, ONU 9) is packed at
  // word 0.
  function automatic void case_quiet();
    grant_rec_t expected[$];
    grant_rec_t quiet;
    int         verdict;
    fresh();
    put_tenant(5, 0, 1, 0, 0);
    put_tcont(5, 40, 0, 0, 0, 0, 140, 8, 0, 1'b1);
    put_tcont(5, 41, 64, 0, 0, 0, 141, 9, 0, 1'b1);
    put_placement(5, 2, 1000, 500, 40, 1'b1, 0, 0);
    commit(5);
    model.sync(5);
    model.copy_done(5);
    verdict = model.hint(5, hint_record(40, 3, 300), model.frame_count(5));
    check(verdict == 0, $sformatf("quiet: hint verdict %0d", verdict));
    verdict = model.hint(5, hint_record(40, 2, 300), model.frame_count(5));
    check(verdict == 1, $sformatf("quiet: late hint verdict %0d", verdict));
    verdict = model.hint(5, hint_record(40, 4, 600), model.frame_count(5));
    check(verdict == 2, $sformatf("quiet: oversized hint verdict %0d", verdict));
    model.qw_set(3, 2000, 999);
    check(model.command(5, CMD_QUIET, model.frame_count(5)) == RESULT_OK, "quiet: request refused");
    check(model.command(5, CMD_QUIET, model.frame_count(5)) == RESULT_BUSY,
          "quiet: second request");
    model.sync(5);
    quiet          = '0;
    quiet.kind     = GRANT_QUIET;
    quiet.port     = 3'd5;
    quiet.alloc_id = 14'd999;
    quiet.start    = 16'd1300;
    quiet.size     = 16'd2000;
    expected.push_back(grant(5, 0, 41, 141, 0, 64, 1'b1));
    expected.push_back(grant(5, 0, 40, 140, 1000, 300, 1'b1));
    expected.push_back(quiet);
    check_map("quiet", 5, 3, expected);
    check((model.irq_status() & (1 << IRQ_QUIET_PLACED)) != 0, "quiet: QUIET_PLACED not raised");
    check((model.irq_status() & (1 << IRQ_LATE_HINT)) != 0, "quiet: LATE_HINT not raised");
  endfunction

  // ===========================================================================
  // Case 6b: deferred and cancelled quiet window
  // ===========================================================================

  // A fixed placement at [19000, 19500) leaves gaps of 19,000 and 19,380
  // words, so a window of 20,000 words is deferred and stays pending.  A
  // request of length zero then cancels it.
  function automatic void case_quiet_deferred();
    grant_rec_t expected[$];
    logic [31:0] data[4];
    fresh();
    put_tenant(5, 0, 1, 0, 0);
    put_tcont(5, 40, 0, 0, 0, 0, 140, 8, 0, 1'b1);
    put_placement(5, 0, 19000, 500, 40, 1'b0, 0, 0);
    commit(5);
    model.sync(5);
    model.copy_done(5);
    model.qw_set(2, 20000, 5);
    check(model.command(5, CMD_QUIET, model.frame_count(5)) == RESULT_OK,
          "deferred: request refused");
    model.sync(5);
    expected.push_back(grant(5, 0, 40, 140, 19000, 500, 1'b1));
    check_map("deferred", 5, 3, expected);
    check((model.irq_status() & (1 << IRQ_QUIET_DEFERRED)) != 0,
          "deferred: QUIET_DEFERRED not raised");
    check((model.status() & (1 << 29)) != 0, "deferred: QUIET_PENDING clear");
    check((model.port_flags(5) & 4) != 0, "deferred: PORT_FLAGS.QUIET_DEFERRED clear");
    model.qw_set(2, 0, 5);
    check(model.command(5, CMD_QUIET, model.frame_count(5)) == RESULT_OK,
          "deferred: cancel refused");
    check((model.status() & (1 << 29)) == 0, "deferred: QUIET_PENDING after cancel");
    model.stats(5, 1'b0, TENANTS, data);
    check(data[3][23:16] == 8'd1 && data[3][31:24] == 8'd0, "deferred: quiet counters");
  endfunction

  // ===========================================================================
  // Case 4b: minimum rate and maximum rate
  // ===========================================================================

  // The set-up of case 4, with C0 = 880 and tenants of weight 64 and 1.
  //
  // Minimum rate.  Tenant 1 has min_rate 200, so it wins the first four
  // dispatches by the minimum-rate rule (64 words each, MIN 200, 136, 72, 8,
  // 0).  The clamp S1 <= V + INC(1024, 1) never binds.  V is then 16,132
  // and S0 = 0, so tenant 0 takes the remaining 624 words (nine grains and
  // 48).  Map: T-CONT 0 at 0 (624), T-CONT 1 at 624 (256), T-CONT 100 at 880.
  //
  // Maximum rate.  Tenant 0 has max_rate 100.  It takes 64 words, tenant 1
  // takes 64, and tenant 0 takes its last 36 tokens (q0 = min(64, 960, 36,
  // 752)).  Tenant 0 is then no candidate, and tenant 1 takes eleven grains
  // until C = 12 is below 16.  Map: T-CONT 0 at 0 (100), T-CONT 1 at 100
  // (768), T-CONT 100 at 868.
  function automatic void rates_setup(int min_rate, int max_rate);
    fresh();
    put_tenant(2, 0, 64, 0, max_rate);
    put_tenant(2, 1, 1, min_rate, 65535);
    put_tenant(2, 2, 1, 0, 0);
    put_tcont(2, 0, 0, 0, 0, 5000, 500, 0, 0, 1'b1);
    put_tcont(2, 1, 0, 0, 0, 5000, 501, 1, 1, 1'b1);
    put_tcont(2, 100, 38000, 0, 0, 0, 600, 2, 2, 1'b1);
    commit(2);
    model.sync(2);
    model.copy_done(2);
    model.sync(2);
    model.report(2, occupancy(0, 2, 5000), model.frame_count(2));
    model.report(2, occupancy(1, 2, 5000), model.frame_count(2));
    model.sync(2);
  endfunction

  function automatic void case_rates();
    grant_rec_t expected[$];
    rates_setup(200, 65535);
    expected.push_back(grant(2, 0, 0, 500, 0, 624, 1'b1));
    expected.push_back(grant(2, 0, 1, 501, 624, 256, 1'b1));
    expected.push_back(grant(2, 0, 100, 600, 880, 38000, 1'b1));
    check_map("minimum rate", 2, 4, expected);

    rates_setup(0, 100);
    expected.delete();
    expected.push_back(grant(2, 0, 0, 500, 0, 100, 1'b1));
    expected.push_back(grant(2, 0, 1, 501, 100, 768, 1'b1));
    expected.push_back(grant(2, 0, 100, 600, 868, 38000, 1'b1));
    check_map("maximum rate", 2, 4, expected);
  endfunction

  // ===========================================================================
  // Case 4i: charge remainder cleared on a weight change
  // ===========================================================================

  // The set-up of case 4 without tenant 1, and tenant 0 at weight 7. Tenant 0
  // is the only candidate and takes all of C0 = 880 words, so its charges sum
  // to n = 4,096 * 880 = 3,604,480 and r[0] = n mod 7 = 5.  The next commit
  // sets weight 3, which clears r[0] at the boundary.  The build takes 880
  // words again and leaves r[0] = 3,604,480 mod 3 = 1.  Had the remainder of 5
  // been kept, it would leave (5 + 3,604,480) mod 3 = 0.
  function automatic void case_reweight();
    fresh();
    put_tenant(2, 0, 7, 0, 65535);
    put_tenant(2, 2, 1, 0, 0);
    put_tcont(2, 0, 0, 0, 0, 5000, 500, 0, 0, 1'b1);
    put_tcont(2, 100, 38000, 0, 0, 0, 600, 2, 2, 1'b1);
    commit(2);
    model.sync(2);
    model.copy_done(2);
    model.sync(2);
    model.report(2, occupancy(0, 2, 5000), model.frame_count(2));
    model.sync(2);
    check(model.surplus_words(2, 0) == 880, $sformatf(
          "reweight: surplus %0d at weight 7", model.surplus_words(2, 0)));
    check(model.tenant_remainder(2, 0) == 5, $sformatf(
          "reweight: remainder %0d at weight 7", model.tenant_remainder(2, 0)));

    model.copy_done(2);
    put_tenant(2, 0, 3, 0, 65535);
    commit(2);
    model.sync(2);
    check(model.surplus_words(2, 0) == 880, $sformatf(
          "reweight: surplus %0d at weight 3", model.surplus_words(2, 0)));
    check(model.tenant_remainder(2, 0) == 1, $sformatf(
          "reweight: remainder %0d at weight 3", model.tenant_remainder(2, 0)));
    check(model.errors() == 0, "reweight: model errors");
  endfunction

  // ===========================================================================
  // Case 9: fluid reference
  // ===========================================================================

  // Weights 3 and 1 share 400 words: fluid shares 300 and 100.  With a cap of
  // 100 on tenant 0 the shares are 100 and 300.
  function automatic void case_gps();
    ccd_gps gps;
    int     weight    [16];
    bit     backlogged[16];
    int     cap       [16];
    int     got       [16];
    gps = new(2);
    foreach (weight[t]) begin
      weight[t] = 1;
      backlogged[t] = 1'b0;
      cap[t] = 0;
      got[t] = 0;
    end
    weight[0] = 3;
    backlogged[0] = 1'b1;
    backlogged[1] = 1'b1;
    got[0] = 250;
    got[1] = 150;
    gps.frame(1, 400, weight, backlogged, got);
    check(gps.lag(1, 0) > 49.99 && gps.lag(1, 0) < 50.01, $sformatf(
          "gps: lag 0 is %f", gps.lag(1, 0)));
    check(gps.lag(1, 1) > -50.01 && gps.lag(1, 1) < -49.99, $sformatf(
          "gps: lag 1 is %f", gps.lag(1, 1)));
    cap[0] = 100;
    cap[1] = 1000;
    got[0] = 100;
    got[1] = 300;
    gps.frame_capped(0, 400, weight, cap, got);
    check(gps.lag(0, 0) > -0.01 && gps.lag(0, 0) < 0.01, $sformatf(
          "gps: capped lag 0 is %f", gps.lag(0, 0)));
    check(gps.lag(0, 1) > -0.01 && gps.lag(0, 1) < 0.01, $sformatf(
          "gps: capped lag 1 is %f", gps.lag(0, 1)));
  endfunction

  // ===========================================================================
  // Budget: more surplus T-CONTs than records
  // ===========================================================================

  // 1,000 reporting T-CONTs on 256 ONUs and 16 tenants each want 40 words,
  // so the allocation budget of 256 runs out.  A map must still hold at most
  // 256 records.
  function automatic void case_budget();
    grant_rec_t recs  [$];
    int         frame;
    int         most;
    fresh();
    put_ok(0, TABLE_PORT, 0, {16'd1024, 16'd32}, {16'd0, 8'd0, 8'd200});
    for (int t = 0; t < TENANTS; t++) put_tenant(0, t, 1, 0, 60000);
    for (int i = 0; i < 1000; i++) put_tcont(0, i, 0, 0, 0, 40, i, i % ONUS, i % TENANTS, 1'b1);
    commit(0);
    most = 0;
    for (int f = 0; f < 12; f++) begin
      for (int i = 0; i < 1000; i++)
      model.report(0, occupancy(i, model.frame_count(0), 40), model.frame_count(0));
      model.sync(0);
      model.copy_done(0);
      model.predicted_map(0, recs, frame);
      if (recs.size() > most) most = recs.size();
    end
    check(most <= MAX_RECORDS, $sformatf("budget: a map of %0d records", most));
    check(most > 200, $sformatf("budget: the budget was not reached, %0d records", most));
    check(model.errors() == 0, $sformatf("budget: %0d model errors", model.errors()));
  endfunction

  // ===========================================================================
  // Case 4i: budget reserve for needy tenants
  // ===========================================================================

  // Overheads are zero. On ONU 0, tenant 0 holds T-CONT 0 (no allocation)
  // and T-CONT 1 (fixed 16), tenant 1 T-CONT 2 and tenant 3 T-CONT 3, each
  // with 1,000 words of best-effort demand. T-CONTs
  // 4 to 256 of tenant 2, which has no max-rate tokens, sit on ONU 2 with
  // fixed words, T-CONT 4 with 34,448 and the others with 16. GN = 254, so
  // B0 = 2 and C0 = 38,880 - 34,448 - 253 * 16 = 384.
  //
  // Tenants 1 and 3 hold no allocation when the phase starts and are marked,
  // so N = 2 and tenant 0 takes with max(0, B - N) = 0. Its take selects
  // T-CONT 0 first (same key as T-CONT 1, filed first), sets it aside and
  // takes T-CONT 1, which holds its fixed allocation. Tenants 1 and 3 each
  // reserve one. With equal weights the dispatches go to tenants 0, 1 and 3
  // in turn, 64 words each, until C is 0, so every tenant gets 128 words.
  // Without the reserve tenant 0 would reserve for T-CONT 0 and tenant 3
  // would sit out. Map of frame 2: ONU 0 with T-CONT 1 at 0 (144), T-CONT 2
  // at 144 (128) and T-CONT 3 at 272 (128) in creation order, then ONU 2
  // from 400.
  //
  // With short set, tenant 5 also holds T-CONT 257 (ONU 0) without an
  // allocation, so three tenants are marked against B0 = 2. Tenants 1 and 3
  // reserve first, and tenant 5 then finds a budget of 0 and sits out by
  // step 1 of its take, which sets BUDGET_SHORT. The map is the same.
  function automatic void case_reserve(bit short);
    grant_rec_t expected[$];
    string      name;
    name = short ? "reserve short" : "reserve";
    fresh();
    put_ok(4, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd0, 8'd16});
    put_tenant(4, 0, 1, 0, 65535);
    put_tenant(4, 1, 1, 0, 65535);
    put_tenant(4, 2, 1, 0, 0);
    put_tenant(4, 3, 1, 0, 65535);
    put_tcont(4, 0, 0, 0, 0, 1000, 700, 0, 0, 1'b1);
    put_tcont(4, 1, 16, 0, 0, 1000, 701, 0, 0, 1'b1);
    put_tcont(4, 2, 0, 0, 0, 1000, 702, 0, 1, 1'b1);
    put_tcont(4, 3, 0, 0, 0, 1000, 703, 0, 3, 1'b1);
    put_tcont(4, 4, 34448, 0, 0, 0, 704, 2, 2, 1'b1);
    for (int i = 5; i < 257; i++) put_tcont(4, i, 16, 0, 0, 0, 700 + i, 2, 2, 1'b1);
    if (short) begin
      put_tenant(4, 5, 1, 0, 65535);
      put_tcont(4, 257, 0, 0, 0, 1000, 957, 0, 5, 1'b1);
      model.report(4, occupancy(257, 0, 1000), model.frame_count(4));
    end
    for (int i = 0; i < 4; i++) model.report(4, occupancy(i, 0, 1000), model.frame_count(4));
    commit(4);
    model.sync(4);
    expected.push_back(grant(4, 0, 1, 701, 0, 144, 1'b1));
    expected.push_back(grant(4, 0, 2, 702, 144, 128, 1'b0));
    expected.push_back(grant(4, 0, 3, 703, 272, 128, 1'b0));
    expected.push_back(grant(4, 0, 4, 704, 400, 34448, 1'b1));
    for (int i = 5; i < 257; i++)
      expected.push_back(grant(4, 0, i, 700 + i, 34848 + 16 * (i - 5), 16, 1'b0));
    check_map(name, 4, 2, expected);
    check(model.tenant_events(4, 0, "aside") == 1,
          $sformatf("%s: tenant 0 set %0d T-CONTs aside, 1 expected", name,
                    model.tenant_events(4, 0, "aside")));
    check(model.tcont_surplus(4, 0) == 0, $sformatf("%s: T-CONT 0 got surplus words", name));
    check(model.budget(4) == 2, $sformatf("%s: budget %0d at the start of the phase", name,
                                          model.budget(4)));
    check(((model.port_flags(4) >> 4) & 1) == int'(short),
          $sformatf("%s: PORT_FLAGS 0x%0h, BUDGET_SHORT %0d expected", name, model.port_flags(4),
                    short));
    check(model.errors() == 0, $sformatf("%s: model errors", name));
  endfunction

  // ===========================================================================
  // Case 4j: dispatch limit and a commit that changes it
  // ===========================================================================

  // Overheads are zero, max_alloc is 128 and grain 4,096, so the limit is
  // D = min(4096, max(32, 64 - 15)) = 49. Tenants 0 and 1 (weight 1) hold
  // T-CONTs 0 and 1, both on ONU 0, with 5,000 words of best-effort
  // demand, and T-CONT 100 of tenant 2 (no tokens, ONU 2) holds 38,680 fixed
  // words, so C0 = 200. The tenants take 49 words in turn, and after four
  // dispatches C is 4, below 16, so each gets 98 words. With dispatches of
  // the grain, tenant 0 would take its whole 128-word round first.
  //
  // Build 2 runs after max_alloc is written as 160 without a commit, so the
  // limit stays 49 and the map is the same. The commit then flips at build 3
  // and D = min(4096, max(32, 80 - 15)) = 65. S[0] = S[1] = V = 98 * 4,096
  // after build 2. Tenant 0 takes 65 words (S[0] ahead of V), tenant 1 65,
  // and tenant 0 65 more, which leaves C = 5. Map of frame 4: T-CONT 0 at 0
  // (130) and T-CONT 1 at 130 (65) in one burst, T-CONT 100 at 195.
  function automatic void case_limit();
    grant_rec_t expected[$];
    fresh();
    put_ok(6, TABLE_PORT, 0, {16'd128, 16'd4096}, {16'd0, 8'd0, 8'd16});
    put_tenant(6, 0, 1, 0, 65535);
    put_tenant(6, 1, 1, 0, 65535);
    put_tenant(6, 2, 1, 0, 0);
    put_tcont(6, 0, 0, 0, 0, 5000, 800, 0, 0, 1'b1);
    put_tcont(6, 1, 0, 0, 0, 5000, 801, 0, 1, 1'b1);
    put_tcont(6, 100, 38680, 0, 0, 0, 802, 2, 2, 1'b1);
    model.report(6, occupancy(0, 0, 5000), model.frame_count(6));
    model.report(6, occupancy(1, 0, 5000), model.frame_count(6));
    commit(6);
    model.sync(6);
    model.copy_done(6);
    expected.push_back(grant(6, 0, 0, 800, 0, 98, 1'b1));
    expected.push_back(grant(6, 0, 1, 801, 98, 98, 1'b0));
    expected.push_back(grant(6, 0, 100, 802, 196, 38680, 1'b1));
    check_map("limit, build 1", 6, 2, expected);

    put_ok(6, TABLE_PORT, 0, {16'd160, 16'd4096}, {16'd0, 8'd0, 8'd16});
    model.sync(6);
    check_map("limit, build 2", 6, 3, expected);

    commit(6);
    model.sync(6);
    expected.delete();
    expected.push_back(grant(6, 0, 0, 800, 0, 130, 1'b1));
    expected.push_back(grant(6, 0, 1, 801, 130, 65, 1'b0));
    expected.push_back(grant(6, 0, 100, 802, 195, 38680, 1'b1));
    check_map("limit, build 3", 6, 4, expected);
    check(model.errors() == 0, "limit: model errors");
  endfunction

  // ===========================================================================
  // Case 7: write checks, BUSY, rejection
  // ===========================================================================

  function automatic void case_host();
    logic    [31:0] data[4];
    result_e        res;

    // code order during initialization
    model.reset();
    check(model.command(6, CMD_NONE, 0) == RESULT_BAD_VALUE, "host: unknown operation in init");
    check(model.command(6, CMD_COMMIT, 0) == RESULT_BUSY, "host: commit in init");
    check(put(6, table_e'(4'd7), 5000, 32'd5) == RESULT_BUSY, "host: bad write in init");
    model.ind_read(6, 7, 5000, 1'b0, data, res);
    check(res == RESULT_BUSY, "host: bad read in init");
    model.init_done();

    check(put(6, TABLE_TCONT, 1, 32'd5) == RESULT_BAD_VALUE, "host: fixed 5 accepted");
    check(put(6, TABLE_PLACEMENT, 0, 32'h000A_0100, 32'h0001_0000) == RESULT_BAD_VALUE,
          "host: placement of 10 words accepted");
    check(put(6, TABLE_PORT, 0, {16'd1024, 16'd16}) == RESULT_BAD_VALUE, "host: grain 16 accepted");
    check(put(6, TABLE_PORT, 1, {16'd1024, 16'd64}) == RESULT_BAD_INDEX, "host: port index 1");
    check(put(6, TABLE_ONU, 300, 32'd1) == RESULT_BAD_INDEX, "host: ONU 300");
    check(put(6, table_e'(4'd7), 0, 32'd1) == RESULT_BAD_TABLE, "host: table 7");
    check(put(6, TABLE_STATS_LIVE, 0, 32'd1) == RESULT_BAD_TABLE, "host: write to statistics");

    // code order
    check(put(6, table_e'(4'd7), 5000, 32'd5) == RESULT_BAD_TABLE, "host: table before index");
    check(put(6, TABLE_STATS_SNAP, 99, 32'd1) == RESULT_BAD_TABLE, "host: read-only before index");
    check(put(6, TABLE_TCONT, 2000, 32'd5) == RESULT_BAD_INDEX, "host: index before value");
    check(put(9, table_e'(4'd7), 0, 32'd1) == RESULT_BAD_TABLE, "host: table before port");
    check(put(9, TABLE_TCONT, 0, 32'd5) == RESULT_BAD_INDEX, "host: port before value");
    model.ind_read(6, 6, 5000, 1'b0, data, res);
    check(res == RESULT_BAD_TABLE, "host: read of table 6");
    model.ind_read(6, int'(TABLE_STATS_SNAP), 17, 1'b0, data, res);
    check(res == RESULT_BAD_INDEX, "host: snapshot row 17");
    check(model.command(6, CMD_NONE, model.frame_count(6)) == RESULT_BAD_VALUE,
          "host: unknown operation");

    put_tcont(6, 12, 38880, 0, 0, 0, 1, 0, 0, 1'b1);
    model.ind_read(6, int'(TABLE_TCONT), 12, 1'b0, data, res);
    check(res == RESULT_OK && data[0] == 32'd38880 && data[2] == {4'd0, 1'b1, 1'b1, 26'd1},
          "host: shadow read back");
    model.ind_read(6, int'(TABLE_TCONT), 12, 1'b1, data, res);
    check(res == RESULT_OK && data[0] == 32'd0, "host: active read prior_map commit");

    // 38,880 fixed words plus four polls of 16 fail admission
    commit(6);
    check(put(6, TABLE_ONU, 1, 32'd1) == RESULT_BUSY, "host: write during commit");
    check(model.command(6, CMD_COMMIT, model.frame_count(6)) == RESULT_BUSY, "host: second commit");
    check(model.command(6, CMD_NONE, model.frame_count(6)) == RESULT_BAD_VALUE,
          "host: unknown operation during commit");
    check(put(6, table_e'(4'd7), 5000, 32'd5) == RESULT_BUSY, "host: BUSY before BAD_TABLE");
    check(put(6, TABLE_TCONT, 2000, 32'd5) == RESULT_BUSY, "host: BUSY before BAD_INDEX");
    check(put(6, TABLE_TCONT, 2, 32'd5) == RESULT_BUSY, "host: BUSY before BAD_VALUE");
    model.sync(6);
    check((model.irq_status() & (1 << IRQ_COMMIT_REJECTED)) != 0, "host: rejection not raised");
    model.ind_read(6, int'(TABLE_TCONT), 12, 1'b1, data, res);
    check(data[0] == 32'd0, "host: rejected commit changed the active generation");

    // poll_budget 0 makes room, then the commit passes
    put_ok(6, TABLE_PORT, 0, {16'd1024, 16'd64}, {16'd0, 8'd0, 8'd16});
    commit(6);
    model.sync(6);
    model.ind_read(6, int'(TABLE_TCONT), 12, 1'b1, data, res);
    check(data[0] == 32'd38880, "host: accepted commit did not flip");
    check(put(6, TABLE_ONU, 1, 32'd1) == RESULT_BUSY, "host: write during copy-forward");
    model.copy_done(6);
    check(put(6, TABLE_ONU, 1, 32'd1) == RESULT_OK, "host: write after copy-forward");
    check(model.command(6, CMD_DISCARD, model.frame_count(6)) == RESULT_OK, "host: discard");
    model.ind_read(6, int'(TABLE_ONU), 1, 1'b0, data, res);
    check(data[0] == 32'd0, "host: discard kept the shadow edit");
    model.copy_done(6);
    // the snapshot holds the counters from just before the accepting sync
    model.stats(6, 1'b1, 16, data);
    check(data[3][15:8] == 8'd1, "host: snapshot of rejected commits");
    check(data[3][7:0] == 8'd0 && data[0] == 32'd1, $sformatf(
          "host: snapshot holds %0d accepted commits and %0d frames", data[3][7:0], data[0]));
    model.stats(6, 1'b0, 16, data);
    check(data[3][7:0] == 8'd1 && data[0] == 32'd2, "host: live commits and frames");
  endfunction

  // ===========================================================================
  // Case 8: overrun correction of the grant history
  // ===========================================================================

  // T-CONT 0 reports 1,000 words in frame 1 and has a best-effort rate of
  // 600 (BB reaches 1,200), so build 2 grants it 1,000 words in frame 3.  If
  // the map of frame 3 was cut to nothing, build 3 reads G(3) = 0 and the
  // report is not charged: demand stays 1,000.  Sent whole, demand is zero.
  function automatic void case_overrun();
    grant_rec_t recs  [$];
    grant_rec_t none  [$];
    int         frame;
    fresh();
    put_tenant(7, 0, 1, 0, 65535);
    put_tcont(7, 0, 0, 0, 0, 600, 70, 0, 0, 1'b1);
    commit(7);
    model.sync(7);
    model.report(7, occupancy(0, 1, 1000), model.frame_count(7));
    model.sync(7);
    model.predicted_map(7, recs, frame);
    check(frame == 3 && recs.size() == 1 && recs[0].size == 16'd1000, "overrun: map of frame 3");
    model.sync(7);
    check(model.demand_bound(7, 0) == 0, "overrun: demand with the map sent whole");
    model.sent_map(7, 3, none);
    check(model.demand_bound(7, 0) == 1000, "overrun: demand after the cut map");
    check((model.irq_status() & (1 << IRQ_OVERRUN)) != 0, "overrun: OVERRUN not raised");
    model.predicted_map(7, recs, frame);
    check(frame == 4 && recs.size() == 1 && recs[0].size == 16'd1000, "overrun: map of frame 4");
  endfunction

  // ===========================================================================
  // Soak
  // ===========================================================================

  int soak_placed[PORTS][$];

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void soak_config(int port);
    int tconts;
    int chosen [$];
    for (int j = 0; j < PROFILES; j++) put_ok(port, TABLE_PROFILE, j, 32'(pick(0, 48)));
    for (int o = 0; o < 32; o++) put_ok(port, TABLE_ONU, o, 32'(pick(0, 3)));
    for (int t = 0; t < 6; t++) begin
      if (pick(0, 5) == 0) put_ok(port, TABLE_TENANT, t, 32'd0);
      else
        put_tenant(port, t, pick(1, 64), pick(0, 300), pick(0, 4) == 0 ? pick(0, 200) : pick(
                   0, 20000));
    end
    put_ok(port, TABLE_PORT, 0, {16'(pick(32, 38880)), 16'(pick(32, 4096))}, {
           16'd0, 8'(pick(0, 8)), 8'(pick(0, 6))});
    tconts = pick(1, 300);
    soak_placed[port].delete();
    for (int n = 0; n < tconts; n++) begin
      int fixed;
      int index;
      fixed = (pick(0, 5) == 0) ? pick(16, 200) : 0;
      index = pick(0, 1023);
      chosen.push_back(index);
      put_tcont(port, index, fixed, pick(0, 3) == 0 ? pick(0, 200) : 0, pick(0, 400), pick(0, 2000),
                pick(0, 16383), pick(0, 31), pick(0, 5), pick(0, 3) != 0, pick(1, 64), pick(1, 64));
    end
    for (int n = 0; n < 4; n++) begin
      if (pick(0, 1) == 0) begin
        logic [31:0] off[4];
        foreach (off[w]) off[w] = '0;
        void'(model.ind_write(port, int'(TABLE_PLACEMENT), n, off));
      end else begin
        int served;
        served = chosen[pick(0, chosen.size()-1)];
        soak_placed[port].push_back(served);
        put_placement(port, n, n * 9000 + pick(100, 8000), pick(16, 600), served, pick(0, 1) == 1,
                      pick(0, 3), pick(0, 255));
      end
    end
  endfunction

  function automatic void soak_check(int port, int frame);
    grant_rec_t recs      [       $];
    int         got_frame;
    int         last_end;
    int         granted   [int];
    int         overhead  [PROFILES];
    string      where;
    for (int j = 0; j < PROFILES; j++) begin
      logic    [31:0] data[4];
      result_e        res;
      model.ind_read(port, int'(TABLE_PROFILE), j, 1'b1, data, res);
      overhead[j] = int'(data[0][7:0]);
    end
    model.predicted_map(port, recs, got_frame);
    where = $sformatf("soak port %0d frame %0d", port, got_frame);
    check(got_frame == ((frame + 1) & 16'hFFFF), $sformatf(
          "%s: expected frame %0d", where, frame + 1));
    check(recs.size() >= 1 && recs.size() <= MAX_RECORDS, $sformatf(
          "%s: %0d records", where, recs.size()));
    last_end = 0;
    foreach (recs[n]) begin
      int low;
      int high;
      check(recs[n].port == PORT_W'(port), $sformatf("%s: record %0d port", where, n));
      if (recs[n].kind == GRANT_EMPTY) begin
        check(recs.size() == 1, $sformatf("%s: empty record among others", where));
        continue;
      end
      if (recs[n].kind == GRANT_QUIET) seen_quiet++;
      low  = int'(recs[n].start);
      high = low + int'(recs[n].size);
      if (recs[n].kind == GRANT_ALLOC) begin
        check(recs[n].size >= 16'(MIN_GRANT), $sformatf(
              "%s: record %0d of %0d words", where, n, recs[n].size));
        if (recs[n].first) low -= overhead[recs[n].profile];
        if (!granted.exists(int'(recs[n].tcont))) granted[int'(recs[n].tcont)] = 0;
        else seen_split++;
        granted[int'(recs[n].tcont)] += int'(recs[n].size);
      end
      check(low >= last_end, $sformatf(
            "%s: record %0d %s overlaps word %0d", where, n, show(recs[n]), last_end));
      check(high <= FRAME_WORDS, $sformatf(
            "%s: record %0d %s ends at %0d", where, n, show(recs[n]), high));
      last_end = high;
    end
    for (int t = 0; t < TENANTS; t++) seen_surplus += model.surplus_words(port, t);
    for (int i = 0; i < TCONTS; i++) begin
      int g;
      g = model.guaranteed_words(port, i);
      if (g == 0) continue;
      check(granted.exists(i) && granted[i] >= g, $sformatf(
            "%s: T-CONT %0d guaranteed %0d", where, i, g));
    end
  endfunction

  // A packing cut, and a surplus cut at the phase's own counts, replay to the
  // map and counters that the rerun of the read history gave
  function automatic void replay_check(int port, int n);
    grant_rec_t  map_rerun      [$];
    grant_rec_t  map_replay       [$];
    int          frame_before;
    int          frame_after;
    logic [31:0] rows_before [StatRows][4];
    logic [31:0] rows_after  [StatRows][4];
    cut_t        cut;
    model.predicted_map(port, map_rerun, frame_before);
    for (int r = 0; r < StatRows; r++) begin
      model.stats(port, 1'b0, r, rows_before[r]);
    end
    cut = '{CUT_PACKING, 1'b1, 0, 0, 0};
    if (n % 2 == 1) begin
      cut.phase = CUT_SURPLUS;
      cut.visits = TCONTS;
      model.build_counts(port, cut.dispatches, cut.takes);
    end
    model.replay_cut(port, cut);
    model.predicted_map(port, map_replay, frame_after);
    for (int r = 0; r < StatRows; r++) begin
      model.stats(port, 1'b0, r, rows_after[r]);
    end
    replays++;
    check(frame_after == frame_before && map_replay == map_rerun, $sformatf(
          "replay: port %0d map of frame %0d differs after a %s replay", port, frame_before,
          cut.phase.name()));
    check(rows_after == rows_before, $sformatf(
          "replay: port %0d counters differ after a %s replay", port, cut.phase.name()));
  endfunction

  function automatic void soak();
    int ports[2];
    bit quiet_before;
    quiet_before = 1'b0;
    ports[0] = 0;
    ports[1] = 6;
    fresh();
    for (int frame = 0; frame < soak_frames; frame++) begin
      foreach (ports[n]) begin
        int         port;
        int         stamp;
        grant_rec_t prior_map   [$];
        int         prior_frame;
        bit         quiet_now;
        port  = ports[n];
        stamp = model.frame_count(port);

        // new configuration now and then
        if (frame % 150 == n * 40) begin
          model.copy_done(port);
          soak_config(port);
          void'(model.command(port, CMD_COMMIT, stamp));
        end
        if (frame % 150 == n * 40 + 1) model.copy_done(port);

        // inputs
        for (int r = 0; r < 40; r++) begin
          model.report(port, occupancy(pick(0, 1023), (stamp - pick(0, 5)) & 16'hFFFF, pick(0, 6000)
                       ), stamp);
        end
        for (int r = 0; r < 3; r++) begin
          int target;
          target = (soak_placed[port].size() > 0 && pick(0, 4) != 0) ?
              soak_placed[port][pick(0, soak_placed[port].size()-1)] : pick(0, 1023);
          void'(model.hint(
              port, hint_record(target, (stamp + pick(0, 5)) & 16'hFFFF, pick(0, 600)), stamp
          ));
        end
        quiet_now = 1'b0;
        if (pick(0, 30) == 0) begin
          model.qw_set((stamp + pick(0, 3)) & 16'hFFFF, pick(0, 6000), pick(0, 16383));
          void'(model.command(port, CMD_QUIET, stamp));
          quiet_now = 1'b1;
        end

        model.predicted_map(port, prior_map, prior_frame);
        model.sync(port);

        // now and then the map read by this build was cut by an overrun
        if (prior_map.size() > 1 && prior_frame == ((stamp + 1) & 16'hFFFF) && pick(
                0, 40
            ) == 0) begin
          grant_rec_t sent [$];
          int         keep;
          keep = pick(0, prior_map.size() - 1);
          for (int r = 0; r < keep; r++) sent.push_back(prior_map[r]);
          model.sent_map(port, prior_frame, sent);
          cuts++;
          if (!quiet_now && !quiet_before) replay_check(port, cuts);
        end
        quiet_before = quiet_now;
        soak_check(port, stamp + 1);
      end
    end
    check(model.errors() == 0, $sformatf("soak: %0d model errors", model.errors()));
    foreach (ports[n]) begin
      logic [31:0] data[4];
      model.stats(ports[n], 1'b0, TENANTS, data);
      $display(
          "soak: port %0d: %0d builds, %0d commits accepted, %0d rejected, %0d quiet placed, %0d deferred, %0d stale, %0d dropped, %0d late",
          ports[n], data[0], data[3][7:0], data[3][15:8], data[3][31:24], data[3][23:16],
          data[2][31:16], data[2][15:0], data[1][31:16]);
      check(data[3][7:0] > 0, "soak: no commit was accepted");
    end
    $display(
        "soak: %0d frames on two ports, %0d cut maps (%0d replayed), %0d quiet windows, %0d split pieces, %0d surplus words",
        soak_frames, cuts, replays, seen_quiet, seen_split, seen_surplus);
    check(cuts > 0, "soak: no overrun cut was exercised");
    check(replays > 0, "soak: no cut build was replayed");
    check(seen_quiet > 0, "soak: no quiet window was placed");
    check(seen_split > 0, "soak: no allocation was split");
    check(seen_surplus > 0, "soak: no surplus word was dispatched");
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    errors = 0;
    checks = 0;
    cuts = 0;
    replays = 0;
    seen_quiet = 0;
    seen_split = 0;
    seen_region = 0;
    seen_surplus = 0;
    if (!$value$plusargs("frames=%d", soak_frames)) soak_frames = 600;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();

    // budget and share cases run alone
    if ($test$plusargs("budget")) begin
      case_budget();
    end else if ($test$plusargs("share")) begin
      case_share_frame();
    end else begin
      case_one_fixed();
      case_two_onus();
      case_split();
      case_weights();
      case_rates();
      case_reweight();
      case_rounds();
      case_share_rounds();
      case_overflow();
      case_aside();
      case_hold();
      case_hold_order();
      case_reserve(1'b0);
      case_reserve(1'b1);
      case_limit();
      case_move();
      case_wrap();
      case_polls();
      case_quiet();
      case_quiet_deferred();
      case_host();
      case_overrun();
      case_gps();
      soak();
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
