// =============================================================================
// ccd_model_calendar_tb.sv
// Directed cases of the model's calendar filing and lookup
// =============================================================================

module ccd_model_calendar_tb;

  import ccd_pkg::*;
  import ccd_model_pkg::*;

  localparam int Tenant = 0;
  localparam int Cal = 2 * Tenant + CalReady;
  localparam tag_t Bucket = tag_t'(1) << BUCKET_SHIFT;
  localparam tag_t Span = tag_t'(1) << 22;
  localparam tag_t Block = tag_t'(1) << 27;

  ccd_model_state st;
  string          name;

  function automatic string check_context();
    return {name, ": "};
  endfunction

  `include "ccd_unit_check.svh"

  // ===========================================================================
  // Calendar access
  // ===========================================================================

  function automatic void fresh(string case_name);
    name = case_name;
    st   = new();
  endfunction

  function automatic void insert(int i, tag_t key);
    cal_insert(st, Cal, i, key);
  endfunction

  function automatic string list_name(int list);
    if (list < SpanList) return $sformatf("bucket %0d", list);
    if (list < BlockList) return $sformatf("span list %0d", list - SpanList);
    if (list < LateList) return $sformatf("block list %0d", list - BlockList);
    if (list == LateList) return "late list";
    return "no list";
  endfunction

  function automatic void expect_list(int i, int list);
    check(st.tc[i].cal_list == list,
          $sformatf("T-CONT %0d with key 0x%08h in %s, expected %s", i, st.tc[i].cal_key,
                    list_name(st.tc[i].cal_list), list_name(list)));
  endfunction

  // The first entry must be i with the base at cb and the given entries
  // walked by the lookup, and is then removed
  function automatic void expect_take(int i, tag_t cb, int walked);
    int head;
    int steps;
    steps = st.ev_walk_steps;
    head  = cal_head(st, Cal);
    steps = st.ev_walk_steps - steps;
    check(head == i, $sformatf("first entry %0d, expected %0d", head, i));
    check(st.cal_base[Cal] == cb,
          $sformatf("base 0x%08h with first entry %0d, expected 0x%08h", st.cal_base[Cal], i, cb));
    check(steps == walked,
          $sformatf("lookup of %0d walked %0d entries, expected %0d", i, steps, walked));
    if (head >= 0) cal_remove(st, head);
  endfunction

  function automatic void expect_empty();
    check(cal_head(st, Cal) == -1, "calendar not empty at the end");
    check(st.cal_count[Cal] == 0, $sformatf("%0d entries counted at the end", st.cal_count[Cal]));
    check(st.errors == 0, $sformatf("%0d model errors", st.errors));
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // DR-80: a span walk into an empty base bucket goes on to the first
  // occupied bucket of the new span, so a key of an earlier bucket of that
  // span filed afterwards goes to the late list
  function automatic void case_span_walk_empty_bucket();
    fresh("span walk into an empty bucket");
    insert(1, 5 * Span + 60 * Bucket);
    insert(2, 6 * Span + 3 * Bucket + 7);
    expect_list(2, SpanList + 6);
    expect_take(1, 5 * Span + 60 * Bucket, 0);
    check(cal_head(st, Cal) == 2, "the span walk found no entry");
    check(st.cal_base[Cal] == 6 * Span + 3 * Bucket,
          $sformatf("base 0x%08h after the span walk, expected 0x%08h", st.cal_base[Cal],
                    6 * Span + 3 * Bucket));
    insert(3, 6 * Span + 1 * Bucket + 9);
    insert(4, 6 * Span + 2 * Bucket);
    insert(5, 6 * Span + 3 * Bucket + 1);
    expect_list(3, LateList);
    expect_list(4, LateList);
    expect_list(5, 3);
    expect_take(3, 6 * Span + 3 * Bucket, 0);
    expect_take(4, 6 * Span + 3 * Bucket, 0);
    expect_take(2, 6 * Span + 3 * Bucket, 0);
    expect_take(5, 6 * Span + 3 * Bucket, 0);
    expect_empty();
  endfunction

  // A block walk into an empty first bucket: the key moves to a span list
  // and then to its bucket, two walk steps for one filing
  function automatic void case_block_then_span();
    fresh("block walk, then span walk");
    insert(1, 0);
    insert(2, 2 * Block + 3 * Span + Bucket + 1);
    expect_list(2, BlockList + 2);
    expect_take(1, 0, 0);
    expect_take(2, 2 * Block + 3 * Span + Bucket, 2);
    check(st.ev_walk_moves == 2, $sformatf("%0d lists walked, expected 2", st.ev_walk_moves));
    expect_empty();
  endfunction

  // DR-81: a key exactly 16 blocks ahead is filed to the block list of the
  // base's own index and is found after every other block list
  function automatic void case_own_block_index();
    fresh("key 16 blocks ahead");
    insert(1, 32'h0001_0000);
    insert(2, 32'h8000_0000);
    insert(3, 32'h7800_0000 + 5);
    insert(4, 32'h1800_0000);
    expect_list(2, BlockList + 0);
    expect_list(3, BlockList + 15);
    expect_list(4, BlockList + 3);
    expect_take(1, 32'h0001_0000, 0);
    expect_take(4, 32'h1800_0000, 1);
    expect_take(3, 32'h7800_0000, 1);
    expect_take(2, 32'h8000_0000, 1);
    expect_empty();
  endfunction

  // A base inside its block, so that a key of the block 16 ahead is less
  // than 2^31 ahead of it. That key waits in the list of the base's own index
  // while the span list and the next block list are taken, and a key of the
  // same block filed once the base has moved on joins it there.
  function automatic void case_own_block_index_mid();
    fresh("key 16 blocks ahead of a base inside its block");
    insert(1, 3 * Block + 10 * Span);
    insert(2, 19 * Block + 5);
    insert(3, 3 * Block + 20 * Span);
    insert(4, 4 * Block);
    expect_list(2, BlockList + 3);
    expect_list(3, SpanList + 20);
    expect_list(4, BlockList + 4);
    expect_take(1, 3 * Block + 10 * Span, 0);
    expect_take(3, 3 * Block + 20 * Span, 1);
    expect_take(4, 4 * Block, 1);
    insert(5, 19 * Block + 9);
    expect_list(5, BlockList + 3);
    expect_take(2, 19 * Block, 2);
    expect_take(5, 19 * Block, 0);
    expect_empty();
  endfunction

  // Keys on both sides of a span and of a block boundary
  function automatic void case_boundaries();
    fresh("span and block boundaries");
    insert(1, 0);
    insert(2, Block);
    insert(3, Block - 1);
    insert(4, Span);
    insert(5, Span - 1);
    insert(6, Span - Bucket);
    expect_list(2, BlockList + 1);
    expect_list(3, SpanList + 31);
    expect_list(4, SpanList + 1);
    expect_list(5, 63);
    expect_list(6, 63);
    expect_take(1, 0, 0);
    expect_take(5, Span - Bucket, 0);
    expect_take(6, Span - Bucket, 0);
    expect_take(4, Span, 1);
    expect_take(3, Block - Bucket, 1);
    expect_take(2, Block, 1);
    expect_empty();
  endfunction

  // A base near 2^32, with keys that wrap into block 0 and 1 and one key
  // behind the base
  function automatic void case_tag_wrap();
    fresh("tags wrapping 2^32");
    insert(1, 32'hFFFF_0000);
    insert(2, 32'h0040_0005);
    insert(3, 32'h0000_1000);
    insert(4, 32'hFFFE_0000);
    insert(5, 32'h0800_0000);
    insert(6, 32'hFFFF_FFFF);
    expect_list(1, 63);
    expect_list(2, BlockList + 0);
    expect_list(3, BlockList + 0);
    expect_list(4, LateList);
    expect_list(5, BlockList + 1);
    expect_list(6, 63);
    expect_take(4, 32'hFFFF_0000, 0);
    expect_take(1, 32'hFFFF_0000, 0);
    expect_take(6, 32'hFFFF_0000, 0);
    expect_take(3, 32'h0000_0000, 2);
    expect_take(2, 32'h0040_0000, 1);
    expect_take(5, 32'h0800_0000, 1);
    check(st.ev_block_wrap == 1, $sformatf("%0d block list wraps, expected 1", st.ev_block_wrap));
    expect_empty();
  endfunction

  // DR-82: 1,020 equal keys in one span list are all walked by one lookup
  // and then taken in filing order
  function automatic void case_span_spike();
    fresh("1,020 keys in one span list");
    insert(0, 0);
    for (int i = 1; i <= 1020; i++) insert(i, 5 * Span + 7);
    expect_list(1020, SpanList + 5);
    expect_take(0, 0, 0);
    expect_take(1, 5 * Span, 1020);
    check(st.ev_walk_longest == 1020,
          $sformatf("longest walk %0d entries, expected 1,020", st.ev_walk_longest));
    for (int i = 2; i <= 1020; i++) expect_take(i, 5 * Span, 0);
    expect_empty();
  endfunction

  // Removal of the head, a middle entry, the tail and the only entry of a
  // span list and of a block list before they are walked
  function automatic void case_removal();
    fresh("removal from span and block lists");
    insert(0, 0);
    for (int i = 1; i <= 4; i++) insert(i, 2 * Span + tag_t'(i));
    for (int i = 5; i <= 8; i++) insert(i, 4 * Block + tag_t'(i));
    insert(9, 6 * Span);
    insert(10, 9 * Block);
    cal_remove(st, 9);
    cal_remove(st, 10);
    cal_remove(st, 1);
    cal_remove(st, 3);
    cal_remove(st, 8);
    cal_remove(st, 6);
    check(st.cal_count[Cal] == 5, $sformatf("%0d entries after removal, expected 5",
                                            st.cal_count[Cal]));
    expect_take(0, 0, 0);
    expect_take(2, 2 * Span, 2);
    expect_take(4, 2 * Span, 0);
    expect_take(5, 4 * Block, 2);
    expect_take(7, 4 * Block, 0);
    expect_empty();
  endfunction

  // Close put-backs go to the head of the late list and leave the base, with
  // span and block lists occupied
  function automatic void case_put_back();
    fresh("put-back beside span and block lists");
    insert(1, 3 * Span);
    insert(2, 7 * Span + 1);
    insert(3, 2 * Block);
    st.tc[4].f = 9 * Span;
    st.tc[5].f = 1;
    cal_put_head(st, Tenant, 4);
    cal_put_head(st, Tenant, 5);
    expect_list(4, LateList);
    expect_list(5, LateList);
    expect_take(5, 3 * Span, 0);
    expect_take(4, 3 * Span, 0);
    expect_take(1, 3 * Span, 0);
    expect_take(2, 7 * Span, 1);
    expect_take(3, 2 * Block, 1);
    expect_empty();
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    errors = 0;
    checks = 0;
    case_span_walk_empty_bucket();
    case_block_then_span();
    case_own_block_index();
    case_own_block_index_mid();
    case_boundaries();
    case_tag_wrap();
    case_span_spike();
    case_removal();
    case_put_back();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
