// ============================================================================
// ccd_tb_plan_pkg.sv  Configuration plans and ONU populations of the tests
// ============================================================================

package ccd_tb_plan_pkg;

  import ccd_pkg::*;
  import ccd_tb_pkg::*;

  class ccd_plan;

    localparam int MARKER = 1001;
    localparam int OVER = 1005;

    // Profiles, ONUs and tenants shared by every plan, T-CONTs disabled
    static function ccd_port_cfg common();
      ccd_port_cfg c;
      c = new();
      foreach (c.profile[j]) c.profile[j].overhead = 8'(24 + 8 * j);
      foreach (c.onu[u]) c.onu[u].profile = 2'(u % PROFILES);
      foreach (c.tenant[t]) begin
        c.tenant[t].enable   = 1'b1;
        c.tenant[t].weight   = 6'(t % 8);
        c.tenant[t].min_rate = '0;
        c.tenant[t].max_rate = 16'hFFFF;
      end
      foreach (c.tcont[i]) begin
        c.tcont[i].alloc_id  = 14'(1024 + i);
        c.tcont[i].onu       = 8'(i / 4);
        c.tcont[i].tenant    = 4'(i % TENANTS);
        c.tcont[i].weight_na = 6'((i * 13) % 64);
        c.tcont[i].weight_be = 6'((i * 7) % 64);
      end
      return c;
    endfunction

    // Fixed and assured service only, reporting and non-reporting ONUs
    static function ccd_port_cfg guaranteed();
      ccd_port_cfg c;
      c = common();
      for (int i = 0; i < TCONTS; i += 8) begin
        c.tcont[i].enable    = 1'b1;
        c.tcont[i].reporting = ((i / 8) % 2) == 0;
        c.tcont[i].fixed     = (i % 24 == 0) ? 16'(32 + 16 * ((i / 24) % 4)) : 16'd0;
        c.tcont[i].assured   = 16'(32 + 16 * ((i / 8) % 6));
      end
      return c;
    endfunction

    // Queues that fill, surplus classes open, demand decides the grants
    static function ccd_port_cfg load();
      ccd_port_cfg c;
      c = common();
      for (int i = 0; i < TCONTS; i += 4) begin
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = (i % 8) == 0;
        c.tcont[i].assured    = (i % 16 == 0) ? 16'd48 : 16'd0;
        c.tcont[i].nonassured = 16'd512;
        c.tcont[i].besteffort = 16'd1024;
      end
      return c;
    endfunction

    // Every T-CONT enabled and reporting, 64 with assured words
    static function ccd_port_cfg full();
      ccd_port_cfg c;
      int          weights[TENANTS];
      weights = '{1, 64, 2, 32, 3, 16, 5, 8, 7, 12, 20, 40, 48, 56, 63, 4};
      c = common();
      foreach (c.tenant[t]) c.tenant[t].weight = 6'(weights[t] - 1);
      foreach (c.tcont[i]) begin
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = 1'b1;
        c.tcont[i].assured    = (i % 16 == (i / 16) % 16) ? 16'd64 : 16'd0;
        c.tcont[i].nonassured = 16'd8192;
        c.tcont[i].besteffort = 16'd0;
      end
      return c;
    endfunction

    // Full load at the smallest grain and round, so that the surplus phase
    // makes the most dispatches and spends the whole allocation budget
    static function ccd_port_cfg worst();
      ccd_port_cfg c;
      c                = full();
      c.port.grain     = 16'(GRAIN_MIN);
      c.port.max_alloc = 16'(MAX_ALLOC_MIN);
      return c;
    endfunction

    // The full-load plan at a given round and grain. With mix, a quarter of
    // each tenant's T-CONTs are heavy, at weight 64 with the full plan's
    // non-assured rate, and the rest light, at weights 1 to 4 with 48 to 80
    // non-assured words a frame, so that their rounds are short. Every tenant
    // still has far more demand than the frame holds.
    static function ccd_port_cfg sweep(int round, int grain, bit mix);
      ccd_port_cfg c;
      c                = full();
      c.port.grain     = 16'(grain);
      c.port.max_alloc = 16'(round);
      if (mix)
        foreach (c.tcont[i]) begin
          if ((i / TENANTS) % 4 == 0) begin
            c.tcont[i].weight_na  = 6'd63;
            c.tcont[i].nonassured = 16'd8192;
          end else begin
            c.tcont[i].weight_na  = 6'((i / (4 * TENANTS)) % 4);
            c.tcont[i].nonassured = 16'(32 + 16 * ((i / TENANTS) % 4));
          end
        end
      return c;
    endfunction

    // Every T-CONT enabled, reporting and sharing its tenant's surplus equally.
    // Each tenant holds T-CONTs in proportion to its weight, so every T-CONT
    // is owed about the same words per frame whatever its tenant. A plan with
    // few T-CONTs in a heavy tenant would leave the T-CONTs of light tenants
    // less than one round over a run, and with nothing owed they may rightly
    // never be served. The round is set by the caller to fit the run.
    static function ccd_port_cfg fair(int max_alloc, int tcont_weight);
      ccd_port_cfg c;
      int          weights[TENANTS];
      int          members[TENANTS];
      int weight_sum, given, next;
      weights = '{1, 64, 2, 32, 3, 16, 5, 8, 7, 12, 20, 40, 48, 56, 63, 4};
      c = full();
      c.port.max_alloc = 16'(max_alloc);
      weight_sum = 0;
      foreach (weights[t]) weight_sum += weights[t];

      // T-CONTs per tenant, at least one each, the rest to the heaviest
      given = 0;
      foreach (members[t]) begin
        members[t] = (TCONTS * weights[t]) / weight_sum;
        if (members[t] < 1) members[t] = 1;
        given += members[t];
      end
      members[1] += TCONTS - given;

      next = 0;
      foreach (members[t]) begin
        for (int n = 0; n < members[t]; n++) begin
          c.tcont[next].tenant    = 4'(t);
          c.tcont[next].weight_na = 6'(tcont_weight - 1);
          c.tcont[next].weight_be = 6'(tcont_weight - 1);
          next++;
        end
      end
      return c;
    endfunction

    // Words per frame owed to the T-CONT with the smallest share of the surplus
    static function real least_share(ccd_port_cfg c);
      real capacity, least;
      int weight_sum, members[TENANTS], assured;
      weight_sum = 0;
      assured    = 0;
      foreach (members[t]) members[t] = 0;
      foreach (c.tcont[i]) begin
        if (!c.serves(i)) continue;
        members[c.tcont[i].tenant]++;
        assured += c.tcont[i].fixed + c.tcont[i].assured;
      end
      foreach (c.tenant[t])
      if (c.tenant[t].enable && members[t] > 0) weight_sum += int'(c.tenant[t].weight) + 1;

      // Every record of the budget is charged a burst overhead, which is pessimistic
      capacity = real'(FRAME_WORDS - assured - MAX_RECORDS * c.hmax());
      least = capacity;
      foreach (members[t]) begin
        real share;
        if (!c.tenant[t].enable || members[t] == 0) continue;
        share = capacity * real'(int'(c.tenant[t].weight) + 1) / real'(weight_sum) /
            real'(members[t]);
        if (share < least) least = share;
      end
      return least;
    endfunction

    localparam int TOGGLE_MEMBERS = 32;
    localparam int TOGGLE_ROOM = 12000;
    localparam int TOGGLE_OPEN_FIRST = 200;
    localparam int TOGGLE_OPEN_FIXED = 8;
    localparam int TOGGLE_FIXED_FIRST = 256;
    localparam int TOGGLE_FIXED = 240;
    localparam int TOGGLE_FIXED_WORDS = 112;
    localparam int TOGGLE_ROUND = 128;

    // Tenant 0 holds 32 backlogged T-CONTs whose weights the commits toggle
    // between 1 and 2, and tenant 1 holds 32 at a steady weight of 2, each
    // T-CONT on its own ONU, at a round of 128 words. On ports 0 to 3 eight
    // fixed T-CONTs leave about 12,000 words to the surplus phase, about one
    // round a T-CONT, and the 64 surplus T-CONTs cannot spend the budget of
    // 248 records. On ports 4 to 7, 240 fixed T-CONTs of 112 words leave a
    // budget of 16 records for the 64 surplus T-CONTs.
    static function ccd_port_cfg weight_toggle(int p);
      ccd_port_cfg c;
      c = common();
      foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
      c.port.grain       = 16'd64;
      c.port.max_alloc   = 16'(TOGGLE_ROUND);
      c.port.poll_budget = 8'd0;
      for (int m = 0; m < 2 * TOGGLE_MEMBERS; m++) begin
        c.tcont[m].enable     = 1'b1;
        c.tcont[m].reporting  = 1'b1;
        c.tcont[m].tenant     = 4'(m / TOGGLE_MEMBERS);
        c.tcont[m].onu        = 8'(m);
        c.tcont[m].nonassured = 16'd8192;
        c.tcont[m].besteffort = 16'd0;
        c.tcont[m].weight_na  = (m < TOGGLE_MEMBERS) ? 6'd0 : 6'd1;
        c.tcont[m].weight_be  = c.tcont[m].weight_na;
      end
      for (int n = 0; n < ((p < PORTS / 2) ? TOGGLE_OPEN_FIXED : TOGGLE_FIXED); n++) begin
        int i;
        i                    = ((p < PORTS / 2) ? TOGGLE_OPEN_FIRST : TOGGLE_FIXED_FIRST) + n;
        c.tcont[i].enable    = 1'b1;
        c.tcont[i].reporting = 1'b0;
        c.tcont[i].tenant    = 4'(TENANTS - 1);
        if (p < PORTS / 2) begin
          c.tcont[i].onu   = 8'(i);
          c.tcont[i].fixed = 16'((FRAME_WORDS - TOGGLE_ROOM) / TOGGLE_OPEN_FIXED / MIN_GRANT * MIN_GRANT);
        end else begin
          c.tcont[i].onu   = 8'(2 * TOGGLE_MEMBERS + n / 4);
          c.tcont[i].fixed = 16'(TOGGLE_FIXED_WORDS);
        end
      end
      return c;
    endfunction

    localparam int WALK_HEAVY = 2;
    localparam int WALK_LIGHT = 1020;
    localparam int WALK_RATE_FIRST = 1088;
    localparam int WALK_STEP = 60;

    // Tenant 0 with WALK_HEAVY T-CONTs of weight 64 and WALK_LIGHT of weight
    // 1, all enabled and reporting, and no poll
    static function ccd_port_cfg overflow_walk_common(int round);
      ccd_port_cfg c;
      c = common();
      foreach (c.tenant[t]) c.tenant[t].weight = 6'd7;
      c.port.grain       = 16'd64;
      c.port.max_alloc   = 16'(round);
      c.port.poll_budget = 8'd0;
      for (int m = 0; m < WALK_HEAVY + WALK_LIGHT; m++) begin
        c.tcont[m].enable    = 1'b1;
        c.tcont[m].reporting = 1'b1;
        c.tcont[m].tenant    = 4'd0;
        c.tcont[m].weight_na = (m < WALK_HEAVY) ? 6'd63 : 6'd0;
      end
      return c;
    endfunction

    // Tenant 0 holds two weight-64 T-CONTs with 2,048 non-assured words a
    // frame and 1,020 weight-1 T-CONTs, all backlogged. With a step, the
    // weight-1 rates rise by that many words a T-CONT from 1,088 words, and
    // the first round of each is its rate, so the ready keys of the weight-1
    // T-CONTs lie from 2^22 + 2^18 to over 2^27 units ahead of the heavy ones
    // and go to the overflow list. A lookup that finds every bucket empty
    // moves the base to the first of them and files only the keys within one
    // horizon, and every later base move walks the rest again. Without a
    // step every weight-1 rate is 8,192 words and their keys are equal.
    static function ccd_port_cfg overflow_walk(int round, int step);
      ccd_port_cfg c;
      c = overflow_walk_common(round);
      for (int m = 0; m < WALK_HEAVY + WALK_LIGHT; m++) begin
        c.tcont[m].besteffort = 16'd0;
        if (m < WALK_HEAVY) c.tcont[m].nonassured = 16'd2048;
        else if (step > 0) c.tcont[m].nonassured = 16'(WALK_RATE_FIRST + step * (m - WALK_HEAVY));
        else c.tcont[m].nonassured = 16'd8192;
      end
      return c;
    endfunction

    // The same tenant and weights with spread demand, as a port meets it in
    // service. Each T-CONT has 16 to 3,000 non-assured and up to 1,000
    // best-effort words a frame, and every burst profile has 32 words of
    // overhead.
    static function ccd_port_cfg overflow_walk_spread(int round);
      ccd_port_cfg c;
      c = overflow_walk_common(round);
      foreach (c.profile[j]) c.profile[j].overhead = 8'd32;
      for (int m = 0; m < WALK_HEAVY + WALK_LIGHT; m++) begin
        c.tcont[m].weight_be  = c.tcont[m].weight_na;
        c.tcont[m].nonassured = 16'($urandom_range(3000, 16));
        c.tcont[m].besteffort = 16'($urandom_range(1000, 0));
      end
      return c;
    endfunction

    localparam int MASS_MEMBERS = 1020;
    localparam int MASS_SETTER = TCONTS - 1;
    localparam int MASS_WORDS = 36000;
    localparam int MASS_SMALL = 16;
    localparam int MASS_STEPS = 4;

    // Tenant 0 alone is enabled, with a max_rate of 0, and holds T-CONTs 0 to
    // 1,019 and 1,023, all reporting and of weight 1, at a round of 38,880
    // words and a grain of 4,096 words, with no poll
    static function ccd_port_cfg overflow_mass();
      ccd_port_cfg c;
      c = common();
      c.port.grain       = 16'd4096;
      c.port.max_alloc   = 16'(FRAME_WORDS);
      c.port.poll_budget = 8'd0;
      foreach (c.tenant[t]) c.tenant[t].enable = (t == 0);
      c.tenant[0].max_rate = 16'd0;
      for (int i = 0; i < TCONTS; i++) begin
        if (i >= MASS_MEMBERS && i != MASS_SETTER) continue;
        c.tcont[i].enable     = 1'b1;
        c.tcont[i].reporting  = 1'b1;
        c.tcont[i].tenant     = 4'd0;
        c.tcont[i].weight_na  = 6'd0;
        c.tcont[i].weight_be  = 6'd0;
        c.tcont[i].nonassured = 16'(MASS_WORDS);
        c.tcont[i].besteffort = 16'd0;
      end
      return c;
    endfunction

    // Occupancy that T-CONT i reports ahead of build step (0 to 3) of the
    // mass move, or -1 for no report. The words leave every tag of the first
    // build in place until the last, when T-CONT 1,023 has set the base of
    // the wait calendar in block 0 and the others are filed into block list 1.
    static function int overflow_mass_report(int step, int i);
      bit member;
      member = i < MASS_MEMBERS;
      if (!member && i != MASS_SETTER) return -1;
      case (step)
        0:       return member ? MASS_WORDS : MASS_SMALL;
        1:       return 0;
        2:       return member ? -1 : MASS_SMALL;
        3:       return member ? MASS_WORDS : 0;
        default: return -1;
      endcase
    endfunction

    // Queues of the framer for a plan
    static function void populate(int p, ccd_port_cfg c, bit backlog_all);
      for (int i = 0; i < TCONTS; i++) begin
        population.rtt[p][i]     = 1 + (c.tcont[i].onu % 3);
        population.respond[p][i] = 1'b1;
        if (!c.tcont[i].enable) population.mode[p][i] = QUEUE_IDLE;
        else if (backlog_all || i % 16 == 0) population.mode[p][i] = QUEUE_BACKLOG;
        else begin
          population.mode[p][i] = QUEUE_FILL;
          population.rate[p][i] = (i * 53) % 2500;
        end
        population.queue[p][i] = (population.mode[p][i] == QUEUE_BACKLOG) ? BACKLOG_WORDS : 0;
        population.last_frame[p][i] = 0;
      end
    endfunction

    static function ccd_port_cfg reconfig();
      ccd_port_cfg c;
      c = guaranteed();
      for (int i = 8; i < TCONTS; i += 16) begin
        c.tcont[i].nonassured = 16'd300;
        c.tcont[i].besteffort = 16'd300;
      end
      c.tcont[MARKER].enable = 1'b1;
      c.tcont[MARKER].onu    = 8'd250;
      c.tcont[MARKER].fixed  = 16'd16;

      // Tenant 15, deleted and added again by the reconfiguration steps
      for (int i = 40; i < TCONTS; i += 256) c.tcont[i].tenant = 4'd15;
      return c;
    endfunction

    static function ccd_port_cfg fronthaul();
      ccd_port_cfg c;
      c = guaranteed();
      for (int n = 0; n < 5; n++) begin
        c.tcont[900+n].enable     = 1'b1;
        c.tcont[900+n].onu        = 8'(240 + n);
        c.tcont[900+n].reporting  = 1'b1;
        c.tcont[900+n].assured    = 16'd0;
        c.tcont[900+n].nonassured = 16'd200;
      end
      c.placement[0] = '{
          phase: 8'd0,
          period_log: 3'd0,
          cooperative: 1'b0,
          enable: 1'b1,
          tcont: 10'd900,
          words: 16'd1200,
          start: 16'd2000
      };
      c.placement[1] = '{
          phase: 8'd1,
          period_log: 3'd1,
          cooperative: 1'b0,
          enable: 1'b1,
          tcont: 10'd901,
          words: 16'd800,
          start: 16'd10000
      };
      c.placement[2] = '{
          phase: 8'd2,
          period_log: 3'd2,
          cooperative: 1'b0,
          enable: 1'b1,
          tcont: 10'd902,
          words: 16'd600,
          start: 16'd20000
      };
      c.placement[3] = '{
          phase: 8'd0,
          period_log: 3'd0,
          cooperative: 1'b1,
          enable: 1'b1,
          tcont: 10'd903,
          words: 16'd2000,
          start: 16'd26000
      };
      c.placement[4] = '{
          phase: 8'd0,
          period_log: 3'd1,
          cooperative: 1'b1,
          enable: 1'b1,
          tcont: 10'd904,
          words: 16'd1500,
          start: 16'd32000
      };
      return c;
    endfunction

    // First word of the largest gap between the regions due in a frame
    static function int largest_gap(ccd_port_cfg c, int frame, output int size);
      int starts[$], ends[$], cursor, best;
      for (int n = 0; n < PLACEMENTS; n++) begin
        placement_cfg_t pl;
        pl = c.placement[n];
        if (!pl.enable || pl.cooperative || !c.due(n, frame) || !c.serves(pl.tcont)) continue;
        starts.push_back(int'(pl.start) - c.overhead_of(pl.tcont));
        ends.push_back(int'(pl.start) + int'(pl.words));
      end
      for (int a = 0; a < starts.size(); a++)
      for (int b = a + 1; b < starts.size(); b++)
      if (starts[b] < starts[a]) begin
        int t;
        t = starts[a];
        starts[a] = starts[b];
        starts[b] = t;
        t = ends[a];
        ends[a] = ends[b];
        ends[b] = t;
      end
      cursor = 0;
      best   = 0;
      size   = -1;
      foreach (starts[n]) begin
        if (starts[n] - cursor > size) begin
          size = starts[n] - cursor;
          best = cursor;
        end
        cursor = ends[n];
      end
      if (FRAME_WORDS - cursor > size) begin
        size = FRAME_WORDS - cursor;
        best = cursor;
      end
      return best;
    endfunction

  endclass

endpackage
