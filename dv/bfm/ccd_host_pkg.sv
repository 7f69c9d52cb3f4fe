// ============================================================================
// ccd_host_pkg.sv  AXI4-Lite host driver with configuration tasks
// ============================================================================

package ccd_host_pkg;

  import ccd_pkg::*;
  import ccd_model_pkg::*;
  import ccd_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  class ccd_host;

    virtual ccd_axil_if                   vif;

    // ==========================================================================
    // Bus state
    // ==========================================================================

    bit                                   write_lock;
    bit                                   read_lock;
    bit                                   write_open;
    bit                                   read_open;
    time                                  edge_seen;

    // Indirect and command sequences hold the lock from their first register
    // write to their last read, so sequences of different callers never mix.
    // A posted status read holds back the next IND_CMD until it is answered.
    bit                                   sequence_lock;
    int                                   status_posted;
    longint                               last_ar_cycle;
    longint                               last_write_cycle;
    logic               [PORTS-1:0][15:0] last_write_stamps;

    // Cached indirect registers, forgotten after an indirect read or a reset
    logic               [     31:0]       ind_data_cache    [4];
    bit                                   ind_data_known    [4];
    logic               [     31:0]       ind_addr_cache;
    bit                                   ind_addr_known;

    int                                   accesses;
    int                                   refusals_seen;

    // Model expectations taken in the cycle a write is accepted
    result_e                              cmd_expected;
    int                                   cmd_stamp;
    result_e                              ind_expected;
    logic               [     31:0]       ind_read_expected [4];
    logic               [     31:0]       qw_frame_value;
    logic               [     31:0]       qw_param_value;

    function new(virtual ccd_axil_if bus);
      vif            = bus;
      vif.awvalid    = 1'b0;
      vif.awaddr     = '0;
      vif.wvalid     = 1'b0;
      vif.wdata      = '0;
      vif.wstrb      = '0;
      vif.bready     = 1'b0;
      vif.arvalid    = 1'b0;
      vif.araddr     = '0;
      vif.rready     = 1'b0;
      write_lock     = 1'b0;
      read_lock      = 1'b0;
      write_open     = 1'b0;
      read_open      = 1'b0;
      edge_seen      = 0;
      sequence_lock  = 1'b0;
      status_posted  = 0;
      last_ar_cycle  = 0;
      accesses       = 0;
      refusals_seen  = 0;
      qw_frame_value = '0;
      qw_param_value = '0;
      forget_cache();
    endfunction

    // Masters drop every valid while reset is asserted
    function void on_reset();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      write_lock     = 1'b0;
      read_lock      = 1'b0;
      write_open     = 1'b0;
      read_open      = 1'b0;
      qw_frame_value = '0;
      qw_param_value = '0;
      forget_cache();
    endfunction

    function void forget_cache();
      foreach (ind_data_known[n]) ind_data_known[n] = 1'b0;
      ind_addr_known = 1'b0;
    endfunction

    // The model sees every write with side effects in bus order and ahead of a
    // sync of the same cycle, as the block orders them.
    function void write_accepted(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
      if (strb != 4'hF) return;
      if (addr == 12'(rc("REG_CMD"))) begin
        int      port;
        cmd_op_e op;
        port = fget(data, "CMD_PORT");
        op   = cmd_op_e'(fget(data, "CMD_OP"));
        cmd_stamp    = int'(vif.frame_count[port]);
        cmd_expected = model.command(port, op, cmd_stamp);
      end else if (addr == 12'(rc("REG_IND_CMD"))) begin
        int port, table_id, index;
        bit active;
        if (!ind_addr_known || !(ind_data_known[0] && ind_data_known[1] && ind_data_known[2] &&
                                 ind_data_known[3]) && data == rc(
                "IND_CMD_WRITE"
            )) begin
          fail("host: indirect command with unknown address or data registers");
          return;
        end
        port     = fget(ind_addr_cache, "IND_ADDR_PORT");
        table_id = fget(ind_addr_cache, "IND_ADDR_TABLE");
        index    = fget(ind_addr_cache, "IND_ADDR_INDEX");
        active   = flag_get(ind_addr_cache, "IND_ADDR_ACTIVE");
        if (data == rc("IND_CMD_WRITE"))
          ind_expected = model.ind_write(port, table_id, index, ind_data_cache);
        else if (data == rc("IND_CMD_READ"))
          model.ind_read(port, table_id, index, active, ind_read_expected, ind_expected);
      end else if (addr == 12'(rc("REG_IRQ_STATUS"))) begin
        model.irq_clear(data);
      end else if (addr == 12'(rc("REG_QW_FRAME")) || addr == 12'(rc("REG_QW_PARAM"))) begin
        if (addr == 12'(rc("REG_QW_FRAME"))) qw_frame_value = data;
        else qw_param_value = data;
        model.qw_set(qw_frame_value & rc("QW_FRAME_MASK"), fget(qw_param_value, "QW_PARAM_LENGTH"),
                     fget(qw_param_value, "QW_PARAM_ALLOC_ID"));
      end
    endfunction

    task clock_edge();
      @(posedge vif.clk);
      edge_seen = $time;
    endtask

    // A transfer starts at a clock edge. A caller that returns from a transfer
    // is still at the edge that ended it, before the interface has stamped it,
    // so the driver's own stamp is checked too.
    task align();
      if ($time != vif.edge_time && $time != edge_seen) clock_edge();
    endtask

    task sequence_take();
      while (sequence_lock) clock_edge();
      sequence_lock = 1'b1;
    endtask

    function void sequence_give();
      sequence_lock = 1'b0;
    endfunction

    // Hold an IND_CMD write until every posted status read has been answered
    task status_wait();
      while (status_posted > 0) clock_edge();
    endtask

    // ==========================================================================
    // AXI4-Lite transactions
    // ==========================================================================

    task axil_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output logic [1:0] resp, output bit ok);
      bit aw_done;
      bit w_done;
      align();
      while (write_lock) clock_edge();
      write_lock = 1'b1;
      ok = 1'b0;
      resp = RESP_SLVERR;
      if (!vif.rst_n) begin
        write_lock = 1'b0;
        return;
      end
      vif.awaddr  <= addr;
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.wvalid  <= 1'b1;
      vif.bready  <= 1'b1;
      write_open = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      while (!(aw_done && w_done)) begin
        clock_edge();
        if (!vif.rst_n) begin
          write_lock = 1'b0;
          return;
        end
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
      end

      // Stamp of the write: the cycle in which both halves were accepted
      last_write_cycle  = cycle_now;
      last_write_stamps = vif.frame_count;
      write_accepted(addr, data, strb);
      do begin
        clock_edge();
        if (!vif.rst_n) begin
          write_lock = 1'b0;
          return;
        end
      end while (!vif.bvalid);
      resp = vif.bresp;
      vif.bready <= 1'b0;
      write_open = 1'b0;
      accesses++;
      ok = 1'b1;
      write_lock = 1'b0;
    endtask

    task axil_read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                   output bit ok);
      bit ar_done;
      align();
      while (read_lock) clock_edge();
      read_lock = 1'b1;
      ok = 1'b0;
      data = '0;
      resp = RESP_SLVERR;
      if (!vif.rst_n) begin
        read_lock = 1'b0;
        return;
      end
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      vif.rready  <= 1'b1;
      read_open = 1'b1;
      ar_done   = 1'b0;
      forever begin
        clock_edge();
        if (!vif.rst_n) begin
          read_lock = 1'b0;
          return;
        end
        if (ar_done && vif.rvalid) break;
        if (vif.arvalid && vif.arready) begin
          ar_done = 1'b1;
          last_ar_cycle = cycle_now;
          vif.arvalid <= 1'b0;
        end
      end
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      read_open = 1'b0;
      accesses++;
      ok = 1'b1;
      read_lock = 1'b0;
    endtask

    // ==========================================================================
    // Register access with response check
    // ==========================================================================

    task reg_write(input logic [11:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      bit ok;
      axil_write(addr, data, 4'hF, resp, ok);
      if (ok && resp != RESP_OKAY)
        fail($sformatf("host: write of 0x%03h answered %0d", addr, resp));
    endtask

    task reg_read(input logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      bit ok;
      axil_read(addr, data, resp, ok);
      if (ok && resp != RESP_OKAY) fail($sformatf("host: read of 0x%03h answered %0d", addr, resp));
    endtask

    task reg_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] expected,
                    input string what);
      logic [31:0] data;
      reg_read(addr, data);
      if ((data & mask) != (expected & mask))
        fail($sformatf(
             "host: %s read 0x%08h, expected 0x%08h under mask 0x%08h", what, data, expected, mask
             ));
    endtask

    // Unmapped addresses answer SLVERR
    task reg_expect_slverr(input logic [11:0] addr);
      logic [31:0] data;
      logic [ 1:0] resp;
      bit          ok;
      axil_read(addr, data, resp, ok);
      if (ok && resp != RESP_SLVERR)
        fail($sformatf("host: read of unmapped 0x%03h answered %0d", addr, resp));
      axil_write(addr, 32'hFFFF_FFFF, 4'hF, resp, ok);
      if (ok && resp != RESP_SLVERR)
        fail($sformatf("host: write of unmapped 0x%03h answered %0d", addr, resp));
    endtask

    // ==========================================================================
    // Indirect access
    // ==========================================================================

    task set_ind_data(input logic [31:0] data[4]);
      for (int n = 0; n < 4; n++) begin
        if (!ind_data_known[n] || ind_data_cache[n] != data[n]) begin
          reg_write(12'(ccd_regs_ind_data(n)), data[n]);
          ind_data_cache[n] = data[n];
          ind_data_known[n] = 1'b1;
        end
      end
    endtask

    task set_ind_addr(input logic [31:0] addr);
      if (!ind_addr_known || ind_addr_cache != addr) begin
        reg_write(12'(rc("REG_IND_ADDR")), addr);
        ind_addr_cache = addr;
        ind_addr_known = 1'b1;
      end
    endtask

    task read_result(input logic [11:0] addr, output result_e res);
      logic [31:0] data;
      reg_read(addr, data);
      res = result_e'(data[3:0]);
    endtask

    // Data, address and command of an indirect write, with the model's result
    task ind_write_issue(input int port, input int table_id, input int index,
                         input logic [31:0] data[4], output result_e expected);
      set_ind_data(data);
      set_ind_addr(ccd_regs_ind_addr(table_id, port, index, 0));
      status_wait();
      reg_write(12'(rc("REG_IND_CMD")), rc("IND_CMD_WRITE"));
      expected = ind_expected;
    endtask

    // Status of an indirect write against the model, kept in the mirror
    task ind_write_check(input int port, input int table_id, input int index,
                         input logic [31:0] data[4], input result_e expected, output result_e res);
      read_result(12'(rc("REG_IND_STATUS")), res);
      if (res != expected)
        fail($sformatf(
             "host: indirect write port %0d table %0d index %0d gave %s, model %s",
             port,
             table_id,
             index,
             res.name(),
             expected.name()
             ));
      if (res == RESULT_OK && table_id <= TABLE_PORT)
        decode_entry(mirror.shadow[port], table_id, index, data);
      if (res != RESULT_OK) refusals_seen++;
    endtask

    // Indirect write, checked against the model and kept in the mirror
    task ind_write(input int port, input int table_id, input int index, input logic [31:0] data[4],
                   output result_e res);
      result_e expected;
      sequence_take();
      ind_write_issue(port, table_id, index, data, expected);
      ind_write_check(port, table_id, index, data, expected, res);
      sequence_give();
    endtask

    // Indirect write whose status is read while the next entry's data and
    // address are written. The caller ends with status_wait before it relies
    // on the mirror.
    task ind_write_posted(input int port, input int table_id, input int index,
                          input logic [31:0] data[4]);
      result_e expected;
      sequence_take();
      ind_write_issue(port, table_id, index, data, expected);
      status_posted++;
      fork
        automatic int posted_port = port;
        automatic int posted_table = table_id;
        automatic int posted_index = index;
        automatic logic [31:0] posted_data[4] = data;
        automatic result_e posted_expected = expected;
        begin
          result_e res;
          ind_write_check(posted_port, posted_table, posted_index, posted_data, posted_expected,
                          res);
          if (res != RESULT_OK)
            fail($sformatf(
                 "host: programming port %0d table %0d index %0d refused %s",
                 posted_port,
                 posted_table,
                 posted_index,
                 res.name()
                 ));
          status_posted--;
        end
      join_none
      sequence_give();
    endtask

    task ind_write_expect(input int port, input int table_id, input int index,
                          input logic [31:0] data[4], input result_e want);
      result_e res;
      ind_write(port, table_id, index, data, res);
      if (res != want)
        fail($sformatf(
             "host: indirect write port %0d table %0d index %0d gave %s, expected %s",
             port,
             table_id,
             index,
             res.name(),
             want.name()
             ));
    endtask

    // Indirect read, checked against the model
    task ind_read(input int port, input int table_id, input int index, input bit active,
                  input bit compare, output logic [31:0] data[4], output result_e res);
      logic    [31:0] expected     [4];
      result_e        expected_res;
      sequence_take();
      set_ind_addr(ccd_regs_ind_addr(table_id, port, index, active));
      status_wait();
      reg_write(12'(rc("REG_IND_CMD")), rc("IND_CMD_READ"));
      expected     = ind_read_expected;
      expected_res = ind_expected;
      read_result(12'(rc("REG_IND_STATUS")), res);
      for (int n = 0; n < 4; n++) reg_read(12'(ccd_regs_ind_data(n)), data[n]);
      foreach (ind_data_known[n]) ind_data_known[n] = 1'b0;
      sequence_give();
      if (!compare) return;
      if (res != expected_res)
        fail($sformatf(
             "host: indirect read port %0d table %0d index %0d gave %s, model %s",
             port,
             table_id,
             index,
             res.name(),
             expected_res.name()
             ));
      else if (res == RESULT_OK && data != expected)
        fail($sformatf(
             "host: indirect read port %0d table %0d index %0d %s gave %h %h %h %h, model %h %h %h %h",
             port,
             table_id,
             index,
             active ? "active" : "shadow",
             data[3],
             data[2],
             data[1],
             data[0],
             expected[3],
             expected[2],
             expected[1],
             expected[0]
             ));
    endtask

    // Statistics rows of one port against the model
    task stats_check(input int port, input bit snapshot);
      logic    [31:0] data[4];
      result_e        res;
      for (int row = 0; row <= TENANTS; row++)
        ind_read(port, snapshot ? TABLE_STATS_SNAP : TABLE_STATS_LIVE, row, 1'b0, 1'b1, data, res);
    endtask

    task stats_row(input int port, input bit snapshot, input int row, output logic [31:0] data[4]);
      result_e res;
      ind_read(port, snapshot ? TABLE_STATS_SNAP : TABLE_STATS_LIVE, row, 1'b0, 1'b0, data, res);
      if (res != RESULT_OK)
        fail($sformatf("host: statistics read port %0d row %0d gave %s", port, row, res.name()));
    endtask

    // ==========================================================================
    // Commands
    // ==========================================================================

    // CMD write, checked against the model; commit acceptance goes to the mirror
    task command(input int port, input cmd_op_e op, output result_e res, output int stamp);
      sequence_take();
      command_sequence(port, op, res, stamp);
      sequence_give();
    endtask

    task command_sequence(input int port, input cmd_op_e op, output result_e res, output int stamp);
      result_e       expected;
      logic    [1:0] resp;
      bit            ok;
      axil_write(12'(rc("REG_CMD")), ccd_regs_cmd_word(int'(op), port), 4'hF, resp, ok);
      stamp = cmd_stamp;
      if (!ok) begin
        res = RESULT_BUSY;
        return;
      end
      if (resp != RESP_OKAY) fail($sformatf("host: CMD write answered %0d", resp));
      expected = cmd_expected;
      read_result(12'(rc("REG_CMD_RESULT")), res);
      if (res != expected)
        fail($sformatf(
             "host: command %s port %0d gave %s, model %s",
             op.name(),
             port,
             res.name(),
             expected.name()
             ));
      if (res == RESULT_OK && op == CMD_COMMIT) void'(mirror.commit(port, stamp));
      if (res == RESULT_OK && op == CMD_DISCARD) mirror.discard(port);
    endtask

    task commit(input int port, output bit accepted_expected, output int stamp);
      result_e res;
      bit      admits;
      admits = mirror.shadow[port].admits();
      command(port, CMD_COMMIT, res, stamp);
      if (res != RESULT_OK)
        fail($sformatf("host: commit of port %0d refused with %s", port, res.name()));
      accepted_expected = admits;
    endtask

    task quiet(input int port, input int frame, input int length, input int alloc_id,
               output result_e res);
      int stamp;
      sequence_take();
      reg_write(12'(rc("REG_QW_FRAME")), frame & rc("QW_FRAME_MASK"));
      reg_write(12'(rc("REG_QW_PARAM")), fput(
                fput(0, "QW_PARAM_LENGTH", length), "QW_PARAM_ALLOC_ID", alloc_id));
      command_sequence(port, CMD_QUIET, res, stamp);
      sequence_give();
    endtask

    // Wait until the port takes writes again, then tell the model
    task settle(input int port);
      logic [31:0] status;
      int          polls;
      polls = 0;
      forever begin
        reg_read(12'(rc("REG_STATUS")), status);
        if (((status >> rc(
                "STATUS_COMMIT_PENDING_SHIFT"
            )) & 1 << port) == 0 && ((status >> rc(
                "STATUS_COPY_BUSY_SHIFT"
            )) & 1 << port) == 0)
          break;
        polls++;
        if (polls > 4000) begin
          fail($sformatf("host: port %0d still pending or copying after %0d polls", port, polls));
          break;
        end
        repeat (32) clock_edge();
      end
      model.copy_done(port);
    endtask

    // Interrupt causes under a mask against the model, then cleared in both
    task irq_check(input int mask, input bit clear);
      logic [31:0] data;
      int          expected;
      reg_read(12'(rc("REG_IRQ_STATUS")), data);
      expected = model.irq_status();
      if ((data & mask) != (expected & mask))
        fail($sformatf(
             "host: IRQ_STATUS 0x%03h, model 0x%03h under mask 0x%03h", data, expected, mask));
      if (clear) reg_write(12'(rc("REG_IRQ_STATUS")), mask);
    endtask

    task port_flags_check(input int port, input int mask);
      logic [31:0] data;
      reg_read(12'(ccd_regs_port_flags(port)), data);
      if ((data & mask) != (model.port_flags(port) & mask))
        fail($sformatf(
             "host: PORT_FLAGS(%0d) 0x%0h, model 0x%0h under mask 0x%0h",
             port,
             data,
             model.port_flags(
                 port
             ),
             mask
             ));
    endtask

    // ==========================================================================
    // Configuration of a whole port from a planned generation
    // ==========================================================================

    // Write every entry in which the plan differs from the mirror's shadow,
    // each status read and checked while the next entry is written
    task program_port(input int port, input ccd_port_cfg plan, output int writes);
      logic [31:0] want[4];
      logic [31:0] have[4];
      writes = 0;
      for (int table_id = TABLE_TCONT; table_id <= TABLE_PORT; table_id++) begin
        for (int index = 0; index < table_size(table_id); index++) begin
          encode_entry(plan, table_id, index, want);
          encode_entry(mirror.shadow[port], table_id, index, have);
          if (want == have) continue;
          ind_write_posted(port, table_id, index, want);
          writes++;
        end
      end
      status_wait();
    endtask

  endclass

endpackage
