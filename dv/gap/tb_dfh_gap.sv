module tb_dfh_gap;

  import dfh_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DRAIN_CYCLES = 20_000;
  localparam int NUM_ACTIVE = 16;
  localparam int STAGING = 4;
  localparam int MAX_PACKET_CELLS = 4;
  localparam int STALL_LAG = 20;
  localparam int QUIET_LIMIT = 16;
  localparam int QUIET_CYCLES = 200;
  localparam int ACTIVE[NUM_ACTIVE] = '{
      0,
      1,
      7,
      63,
      64,
      100,
      200,
      255,
      256,
      300,
      383,
      400,
      448,
      500,
      510,
      511
  };

  logic                          clk;
  logic                          rst_n;
  logic                          init_done;
  logic                          cmd_valid;
  gap_cmd_t                      cmd;
  logic                          stall;
  logic                          rec_valid;
  logic       [   GAP_REC_W-1:0] rec;
  logic       [       TAG_W-1:0] rec_tag;
  logic                          rec_take;
  logic                          ctrl_valid;
  logic       [      CTRL_W-1:0] ctrl;
  logic                          ctrl_take;
  logic                          ctrl_second_valid;
  logic       [      CTRL_W-1:0] ctrl_second;
  logic                          ctrl_second_take;
  logic                          rd_valid;
  logic       [   CHANNEL_W-1:0] rd_channel;
  logic       [    APPEND_W-1:0] pop_count;
  logic       [CELL_COUNT_W-1:0] freed_cells;
  logic       [CELL_COUNT_W-1:0] freed_total;
  logic                          pop_valid;
  logic       [   CHANNEL_W-1:0] pop_channel;
  logic       [      CELL_W-1:0] written_cell;
  logic                          written;
  logic                          deq_valid;
  logic                          deq_ready;
  logic       [      CELL_W-1:0] deq_cell;
  logic                          deq_discard;
  logic                          rel_valid;
  rel_entry_t                    rel;
  logic       [ NUM_CLASSES-1:0] rel_room;
  logic       [NUM_CHANNELS-1:0] direct_busy;
  logic                          free_valid;
  cell_free_t                    free;
  logic       [     GAP_REC_W:0] free_records;

  // The unit runs on a clock that is gated like the power manager does it, open for busy,
  // requests and a random share of idle cycles.
  logic                          gating;
  logic                          unit_busy;
  logic                          unit_request;
  logic                          idle_open;
  logic                          unit_clk_en;
  logic                          dut_clk;
  logic       [  NUM_GROUPS-1:0] group_clk_en;
  longint                        gated_cycles;
  longint                        group_gated_cycles;

  assign unit_request = cmd_valid || rec_take || ctrl_take || ctrl_second_take || rd_valid ||
      free_valid;
  assign unit_clk_en = !gating || !rst_n || unit_busy || unit_request || idle_open;

  dfh_clk_gate u_gate (
      .i_clk      (clk),
      .i_enable   (unit_clk_en),
      .i_test_mode(1'b0),
      .o_clk      (dut_clk)
  );

  always @(posedge clk) begin
    idle_open <= ($urandom_range(0, 99) < 20);
    if (!unit_clk_en) gated_cycles <= gated_cycles + 1;
    if (unit_clk_en && rst_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (!group_clk_en[group]) group_gated_cycles <= group_gated_cycles + 1;
      end
    end
  end

  dfh_gap dut (
      .i_clk              (dut_clk),
      .i_rst_n            (rst_n),
      .i_test_mode        (1'b0),
      .i_group_gating     (gating),
      .o_group_clk_en     (group_clk_en),
      .o_busy             (unit_busy),
      .o_init_done        (init_done),
      .i_cmd_valid        (cmd_valid),
      .i_cmd              (cmd),
      .o_stall            (stall),
      .o_rec_valid        (rec_valid),
      .o_rec              (rec),
      .o_rec_tag          (rec_tag),
      .i_rec_take         (rec_take),
      .o_ctrl_valid       (ctrl_valid),
      .o_ctrl             (ctrl),
      .i_ctrl_take        (ctrl_take),
      .o_ctrl_second_valid(ctrl_second_valid),
      .o_ctrl_second      (ctrl_second),
      .i_ctrl_second_take (ctrl_second_take),
      .i_rd_valid         (rd_valid),
      .i_rd_channel       (rd_channel),
      .o_pop_count        (pop_count),
      .o_freed_cells      (freed_cells),
      .o_freed_total      (freed_total),
      .o_pop_valid        (pop_valid),
      .o_pop_channel      (pop_channel),
      .o_written_cell     (written_cell),
      .i_written          (written),
      .o_deq_valid        (deq_valid),
      .i_deq_ready        (deq_ready),
      .o_deq_cell         (deq_cell),
      .o_deq_discard      (deq_discard),
      .o_rel_valid        (rel_valid),
      .o_rel              (rel),
      .i_rel_room         (rel_room),
      .i_direct_busy      (direct_busy),
      .i_free_valid       (free_valid),
      .i_free             (free),
      .o_free_records     (free_records)
  );

  // a fetch that checks its counts in the cycle an append to its queue is written
  always @(posedge dut_clk) begin
    if (rst_n && dut.u_rel.u_queue.f1_valid_r && dut.u_rel.i_wake &&
        (dut.u_rel.i_wake_queue == dut.u_rel.u_queue.f1_queue_r))
      hits_fetch_at_append <= hits_fetch_at_append + 1;
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // model of the lists, written from the list rules
  typedef struct {
    int           elem;
    elem_kind_e   kind;
    elem_record_t content;
    int           cells;
    longint       arrival;
  } item_t;

  class gap_c;
    int record;
    item_t seg[$];
  endclass

  item_t release_q[NUM_CHANNELS][$];
  gap_c gaps[NUM_CHANNELS][$];
  item_t discard_q[$];

  bit rec_allocated[NUM_GAP_RECORDS];
  logic [TAG_W-1:0] rec_last_tag[NUM_GAP_RECORDS];
  bit ctrl_allocated[NUM_CTRL_ELEMS];

  // channel table
  logic [CLASS_W-1:0] chan_class[NUM_CHANNELS];
  logic chan_stream[NUM_CHANNELS];
  logic chan_ring_en[NUM_CHANNELS];
  logic [RING_W-1:0] chan_ring[NUM_CHANNELS];

  // dfh_buf stand-in
  typedef struct {
    longint due;
    int channel;
    int cells;
    int first_cell;
  } free_t;

  typedef struct {
    int first_cell;
    int channel;
    int cells;
  } deq_t;

  bit cell_busy[NUM_CELLS];
  int cell_channel[NUM_CELLS];
  int cell_cells[NUM_CELLS];
  bit written_bits[NUM_CELLS];
  longint written_due[NUM_CELLS];
  int unwritten[$];
  int recent_cells[$];
  free_t frees[$];
  deq_t expected_deq[$];

  // dfh_out stand-in
  int staging[NUM_CLASSES];
  bit room_block[NUM_CLASSES];
  longint busy_until[NUM_CHANNELS];
  bit busy_force[NUM_CHANNELS];
  int busy_rate;
  int drain_rate;
  int room_rate;
  int deq_rate;
  int written_delay;
  int free_delay;

  // counts and observations
  int pops[NUM_CHANNELS];
  int freed[NUM_CHANNELS];
  int freed_sum;
  longint pop_period[NUM_ELEMS];
  int released;
  int released_markers;
  int released_ctrl;
  int discarded;
  int commands;
  int steps;
  int read_checks;
  int hits_append_at_pop;
  longint last_arrival;
  int after_stall;
  real release_rate_many;
  real release_rate_one;
  int stalled_cycles;
  int max_queued;
  longint shortest_wait;
  int hits_ctrl_at_pop;
  int hits_pop_at_read;
  int hits_fetch_at_append;
  int hits_split_close;
  bit class_changing;
  bit [CLASS_W-1:0] class_before[NUM_CHANNELS];
  bit read_pending;
  int read_channel;
  int read_pops_floor;
  int read_freed_floor;

  assign written = written_bits[written_cell];

  function automatic elem_record_t random_content();
    elem_record_t content;
    content.kind = ($urandom_range(0, 3) == 0) ? ITEM_QUIESCE : ITEM_MARKER;
    content.session_start = 1'($urandom_range(0, 1));
    content.flags = 8'($urandom());
    content.line = line_e'($urandom_range(0, 3));
    content.port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
    content.timestamp = {$urandom(), $urandom()};
    content.seq = {$urandom(), $urandom()};
    content.count = {32'h0, $urandom()};
    return content;
  endfunction

  function automatic gap_uop_t make_uop(gap_op_e op, bit to_release, int list_record, int record,
                                        int new_record, item_t item);
    gap_uop_t uop;
    uop = '0;
    uop.op = op;
    uop.to_release = to_release;
    uop.list_record = GAP_REC_W'(list_record);
    uop.record = GAP_REC_W'(record);
    uop.new_record = GAP_REC_W'(new_record);
    uop.elem_kind = item.kind;
    uop.elem = ELEM_W'(item.elem);
    uop.content = (item.kind == ELEM_HELD) ? '0 : item.content;
    return uop;
  endfunction

  function automatic item_t no_item();
    item_t item;
    item.elem = 0;
    item.kind = ELEM_NONE;
    item.content = '0;
    item.cells = 0;
    item.arrival = 0;
    return item;
  endfunction

  // one cycle of outputs, dfh_buf and dfh_out stand-ins, then cleared drives
  task automatic step();
    @(negedge clk);
    if (!rst_n) return;
    if (int'(dut.u_cmd.cmd_count) > max_queued) max_queued = int'(dut.u_cmd.cmd_count);

    if (rel_valid) check_release();
    if (read_pending) check_read();

    // dequeue
    deq_ready = ($urandom_range(0, 99) < deq_rate);
    if (deq_valid && deq_ready) check_deq();

    // free reports
    free_valid = 1'b0;
    free = '0;
    for (int index = 0; index < frees.size(); index++) begin
      if (frees[index].due <= cycle) begin
        free_valid   = 1'b1;
        free.channel = CHANNEL_W'(frees[index].channel);
        free.cells   = PACKET_CELLS_W'(frees[index].cells);
        freed[frees[index].channel] += frees[index].cells;
        freed_sum += frees[index].cells;
        cell_busy[frees[index].first_cell] = 0;
        written_bits[frees[index].first_cell] = 0;
        recent_cells.push_back(frees[index].first_cell);
        if (recent_cells.size() > 16) void'(recent_cells.pop_front());
        frees.delete(index);
        break;
      end
    end

    // written bits
    for (int index = unwritten.size() - 1; index >= 0; index--) begin
      if (written_due[unwritten[index]] <= cycle) begin
        written_bits[unwritten[index]] = 1;
        unwritten.delete(index);
      end
    end

    // release staging and room
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if ((staging[class_index] > 0) && ($urandom_range(0, 99) < drain_rate))
        staging[class_index]--;
      if ($urandom_range(0, 999) < room_rate) room_block[class_index] = !room_block[class_index];
      rel_room[class_index] = ((STAGING - staging[class_index]) >= 2) && !room_block[class_index];
    end

    // direct deliveries outstanding
    if ($urandom_range(0, 99) < busy_rate) begin
      int channel;
      channel = ACTIVE[$urandom_range(0, NUM_ACTIVE-1)];
      busy_until[channel] = cycle + $urandom_range(1, 24);
    end
    for (int index = 0; index < NUM_ACTIVE; index++) begin
      int channel;
      channel = ACTIVE[index];
      direct_busy[channel] = busy_force[channel] || (busy_until[channel] > cycle);
    end

    cmd_valid = 1'b0;
    rec_take = 1'b0;
    ctrl_take = 1'b0;
    ctrl_second_take = 1'b0;
    rd_valid = 1'b0;
  endtask

  task automatic check_release();
    item_t expected;
    int channel;
    channel = int'(rel.channel);
    if (!rel_room[rel.class_id])
      $fatal(1, "cycle %0d: release on channel %0d without room", cycle, channel);
    if (direct_busy[channel])
      $fatal(
          1, "cycle %0d: release on channel %0d with a direct delivery outstanding", cycle, channel
      );
    staging[rel.class_id]++;
    if (staging[rel.class_id] > STAGING) $fatal(1, "cycle %0d: staging overflow", cycle);
    if (release_q[channel].size() == 0)
      $fatal(1, "cycle %0d: release on channel %0d with nothing queued", cycle, channel);
    expected = release_q[channel].pop_front();
    if (rel.elem_kind != expected.kind)
      $fatal(
          1,
          "cycle %0d: channel %0d released kind %0d, expected %0d (element %0d)",
          cycle,
          channel,
          rel.elem_kind,
          expected.kind,
          expected.elem
      );
    if (((rel.class_id != chan_class[channel]) &&
         !(class_changing && (rel.class_id == class_before[channel]))) ||
        (rel.dest_stream != chan_stream[channel]) ||
        (rel.dest_ring != chan_ring_en[channel]) || (rel.ring != chan_ring[channel]))
      $fatal(1, "cycle %0d: channel %0d released with wrong class or destination", cycle, channel);
    if ((cycle - expected.arrival) < 3)
      $fatal(
          1,
          "cycle %0d: element %0d popped %0d cycles after its command",
          cycle,
          expected.elem,
          cycle - expected.arrival
      );
    pop_period[expected.elem] = cycle;
    if ((cycle - expected.arrival) < shortest_wait) shortest_wait = cycle - expected.arrival;
    pops[channel]++;
    released++;
    case (expected.kind)
      ELEM_HELD: begin
        if (int'(rel.first_cell) != expected.elem)
          $fatal(
              1,
              "cycle %0d: channel %0d released cell %0d, expected %0d",
              cycle,
              channel,
              rel.first_cell,
              expected.elem
          );
        if (!written_bits[expected.elem])
          $fatal(
              1, "cycle %0d: cell %0d released pops_before it was written", cycle, expected.elem
          );
        expected_deq.push_back('{first_cell: expected.elem, channel: channel,
                               cells: expected.cells});
      end
      ELEM_GAP: begin
        if (rel.content != expected.content)
          $fatal(
              1, "cycle %0d: channel %0d marker %0d content differs", cycle, channel, expected.elem
          );
        rec_allocated[expected.elem-int'(ELEM_GAP_BASE)] = 0;
        released_markers++;
      end
      default: begin
        if (rel.content != expected.content)
          $fatal(
              1,
              "cycle %0d: channel %0d control element %0d content differs",
              cycle,
              channel,
              expected.elem
          );
        ctrl_allocated[expected.elem-int'(ELEM_CTRL_BASE)] = 0;
        released_ctrl++;
      end
    endcase
  endtask

  task automatic check_deq();
    deq_t expected;
    int   first_cell;
    first_cell = int'(deq_cell);
    if (!written_bits[first_cell])
      $fatal(1, "cycle %0d: dequeue of unwritten cell %0d", cycle, first_cell);
    if (deq_discard) begin
      while ((discard_q.size() != 0) && (discard_q[0].kind != ELEM_HELD))
      void'(discard_q.pop_front());
      if (discard_q.size() == 0)
        $fatal(1, "cycle %0d: discard of cell %0d not expected", cycle, first_cell);
      if (discard_q[0].elem != first_cell)
        $fatal(
            1, "cycle %0d: discarded cell %0d, expected %0d", cycle, first_cell, discard_q[0].elem
        );
      expected = '{
          first_cell: first_cell,
          channel: cell_channel[first_cell],
          cells: discard_q[0].cells
      };
      void'(discard_q.pop_front());
      discarded++;
    end else begin
      if (expected_deq.size() == 0)
        $fatal(1, "cycle %0d: dequeue of cell %0d not expected", cycle, first_cell);
      expected = expected_deq.pop_front();
      if (expected.first_cell != first_cell)
        $fatal(
            1,
            "cycle %0d: dequeued cell %0d, release order expects %0d",
            cycle,
            first_cell,
            expected.first_cell
        );
    end
    frees.push_back('{due: cycle + $urandom_range(1, free_delay), channel: expected.channel,
                    cells: expected.cells, first_cell: first_cell});
  endtask

  task automatic check_read();
    if (pop_valid && (int'(pop_channel) == read_channel)) hits_pop_at_read++;
    read_pending = 0;
    read_checks++;
    if (int'(pop_count) != (read_pops_floor & 16'hFFFF))
      $fatal(
          1,
          "cycle %0d: pop count %0d of channel %0d, model has %0d",
          cycle,
          pop_count,
          read_channel,
          read_pops_floor
      );
    if (int'(freed_cells) != (read_freed_floor & 16'hFFFF))
      $fatal(
          1,
          "cycle %0d: freed cells %0d of channel %0d, model has %0d",
          cycle,
          freed_cells,
          read_channel,
          read_freed_floor
      );
  endtask

  task automatic pipeline_read(int channel);
    rd_valid = 1'b1;
    rd_channel = CHANNEL_W'(channel);
    read_pending = 1;
    read_channel = channel;
    read_pops_floor = pops[channel];
    read_freed_floor = freed[channel] - ((free_valid && (int'(free.channel) == channel)) ?
                                          int'(free.cells) : 0);
  endtask

  // resources
  function automatic int alloc_cell(int channel, int delay);
    int first_cell;
    first_cell = -1;
    if ((recent_cells.size() != 0) && ($urandom_range(0, 1) == 0)) begin
      first_cell = recent_cells.pop_back();
      if (cell_busy[first_cell]) first_cell = -1;
    end
    while (first_cell < 0) begin
      first_cell = $urandom_range(0, NUM_CELLS - 1);
      if (cell_busy[first_cell]) first_cell = -1;
    end
    cell_busy[first_cell] = 1;
    cell_channel[first_cell] = channel;
    cell_cells[first_cell] = $urandom_range(1, MAX_PACKET_CELLS);
    written_bits[first_cell] = 0;
    written_due[first_cell] = cycle + delay;
    unwritten.push_back(first_cell);
    return first_cell;
  endfunction

  function automatic item_t held_item(int channel, int first_cell);
    item_t item;
    item = no_item();
    item.elem = first_cell;
    item.kind = ELEM_HELD;
    item.cells = cell_cells[first_cell];
    item.arrival = cycle + 1;
    return item;
  endfunction

  function automatic item_t marker_item(int record);
    item_t item;
    item = no_item();
    item.elem = int'(ELEM_GAP_BASE) + record;
    item.kind = ELEM_GAP;
    item.content = random_content();
    item.arrival = cycle + 1;
    return item;
  endfunction

  function automatic item_t ctrl_item(int index);
    item_t item;
    item = no_item();
    item.elem = int'(ELEM_CTRL_BASE) + index;
    item.kind = ELEM_CTRL;
    item.content = random_content();
    item.arrival = cycle + 1;
    return item;
  endfunction

  function automatic int take_record();
    int record;
    record = int'(rec);
    if (rec_allocated[record])
      $fatal(1, "cycle %0d: record %0d offered while allocated", cycle, record);
    if (rec_tag == rec_last_tag[record])
      $fatal(1, "cycle %0d: record %0d offered with its old tag", cycle, record);
    rec_last_tag[record] = rec_tag;
    rec_allocated[record] = 1;
    rec_take = 1'b1;
    return record;
  endfunction

  function automatic int take_ctrl();
    int index;
    index = int'(ctrl);
    if (ctrl_allocated[index])
      $fatal(1, "cycle %0d: control element %0d offered while allocated", cycle, index);
    ctrl_allocated[index] = 1;
    ctrl_take = 1'b1;
    return index;
  endfunction

  function automatic int take_ctrl_second();
    int index;
    index = int'(ctrl_second);
    if (ctrl_allocated[index])
      $fatal(1, "cycle %0d: second control element %0d offered while allocated", cycle, index);
    ctrl_allocated[index] = 1;
    ctrl_second_take = 1'b1;
    return index;
  endfunction

  // list rules of the model
  function automatic void model_append(int channel, bit to_release, int list_index, item_t item);
    item.arrival = cycle + 1;
    if (to_release) release_q[channel].push_back(item);
    else gaps[channel][list_index].seg.push_back(item);
  endfunction

  function automatic void model_splice(int channel, bit to_release, int list_index, gap_c gap);
    while (gap.seg.size() != 0) model_append(channel, to_release, list_index, gap.seg.pop_front());
  endfunction

  function automatic gap_cmd_t new_cmd(int channel, int cells);
    gap_cmd_t command;
    command = '0;
    command.channel = CHANNEL_W'(channel);
    command.class_id = chan_class[channel];
    command.dest_stream = chan_stream[channel];
    command.dest_ring = chan_ring_en[channel];
    command.ring = chan_ring[channel];
    command.cells = CELL_COUNT_W'(cells);
    return command;
  endfunction

  function automatic gap_cmd_t with_uop(gap_cmd_t command, gap_uop_t uop);
    command.uops[command.uop_count] = uop;
    command.uop_count = command.uop_count + 1'b1;
    return command;
  endfunction

  task automatic send(gap_cmd_t command);
    cmd_valid = 1'b1;
    cmd = command;
    last_arrival = cycle + 1;
    commands++;
    steps += int'(command.uop_count);
    step();
  endtask

  task automatic wait_ready();
    while (stall || !init_done) step();
  endtask

  // a close as marker of every open gap, then optionally a session start and a packet
  task automatic restart_channel(int channel, bit with_start, bit with_packet, bit in_lag = 0);
    gap_cmd_t command;
    item_t item;
    int cells;
    if (!in_lag) wait_ready();
    while (with_start && !ctrl_valid) step();
    cells   = 0;
    command = new_cmd(channel, 0);
    while (gaps[channel].size() != 0) begin
      gap_c gap;
      gap = gaps[channel].pop_front();
      item = marker_item(gap.record);
      command = with_uop(command, make_uop(GOP_CLOSE, 1, 0, gap.record, 0, item));
      model_append(channel, 1, 0, item);
      model_splice(channel, 1, 0, gap);
    end
    if (with_start) begin
      item = ctrl_item(take_ctrl());
      command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
      model_append(channel, 1, 0, item);
    end
    if (with_packet) begin
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      cells = item.cells;
      command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
      model_append(channel, 1, 0, item);
    end
    command.cells = CELL_COUNT_W'(cells);
    if (command.uop_count != '0) send(command);
  endtask

  // one legal decision of the pipeline on a channel, sent in this cycle if possible
  task automatic random_op(int channel, output bit sent);
    gap_cmd_t command;
    item_t item;
    int open_gaps;
    int pick;
    int index;
    int record;
    sent = 0;
    open_gaps = gaps[channel].size();
    pick = $urandom_range(0, 99);
    index = (open_gaps == 0) ? 0 : $urandom_range(0, open_gaps - 1);
    command = new_cmd(channel, 0);

    if (open_gaps == 0) begin
      if (pick < 45) begin
        item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
        command.cells = CELL_COUNT_W'(item.cells);
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
      end else if (pick < 52) begin
        if (!ctrl_valid) return;
        item = ctrl_item(take_ctrl());
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
      end else begin
        gap_c gap;
        if (!rec_valid) return;
        record = take_record();
        gap = new();
        gap.record = record;
        item = no_item();
        if (pick < 90) begin
          item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
          command.cells = CELL_COUNT_W'(item.cells);
          gap.seg.push_back(item);
        end
        command = with_uop(command, make_uop(GOP_OPEN, 0, 0, record, 0, item));
        gaps[channel].push_back(gap);
      end
    end else if (pick < 18) begin
      // packet at the high mark joins the last segment
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      command.cells = CELL_COUNT_W'(item.cells);
      command =
          with_uop(command, make_uop(GOP_APPEND, 0, gaps[channel][open_gaps-1].record, 0, 0, item));
      model_append(channel, 0, open_gaps - 1, item);
    end else if (pick < 30) begin
      // packet at the low end of a gap
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      command.cells = CELL_COUNT_W'(item.cells);
      if (index == 0) begin
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
      end else begin
        command =
            with_uop(command, make_uop(GOP_APPEND, 0, gaps[channel][index-1].record, 0, 0, item));
        model_append(channel, 0, index - 1, item);
      end
    end else if (pick < 40) begin
      // packet at the high end of a gap
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      command.cells = CELL_COUNT_W'(item.cells);
      command =
          with_uop(command, make_uop(GOP_PREPEND, 0, 0, gaps[channel][index].record, 0, item));
      gaps[channel][index].seg.push_front(item);
    end else if (pick < 50) begin
      // packet inside a gap
      gap_c upper;
      if (!rec_valid || (open_gaps == GAPS_PER_CHANNEL)) return;
      record = take_record();
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      command.cells = CELL_COUNT_W'(item.cells);
      command =
          with_uop(command, make_uop(GOP_SPLIT, 0, 0, gaps[channel][index].record, record, item));
      upper = new();
      upper.record = record;
      upper.seg = gaps[channel][index].seg;
      gaps[channel][index].seg.delete();
      gaps[channel][index].seg.push_back(item);
      gaps[channel].insert(index + 1, upper);
    end else if (pick < 72) begin
      // gap closed by a packet, by its marker, or by a direct delivery
      gap_c gap;
      int   list_record;
      gap = gaps[channel][index];
      list_record = (index == 0) ? 0 : gaps[channel][index-1].record;
      if (pick < 58) begin
        item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
        command.cells = CELL_COUNT_W'(item.cells);
        rec_allocated[gap.record] = 0;
      end else if ((pick < 68) || (index != 0)) begin
        item = marker_item(gap.record);
      end else begin
        item = no_item();
        rec_allocated[gap.record] = 0;
      end
      command =
          with_uop(command, make_uop(GOP_CLOSE, index == 0, list_record, gap.record, 0, item));
      if (item.kind != ELEM_NONE) model_append(channel, index == 0, index - 1, item);
      model_splice(channel, index == 0, index - 1, gap);
      gaps[channel].delete(index);
    end else if (pick < 78) begin
      // segment thrown away, markers in it return to their pools
      command =
          with_uop(command, make_uop(GOP_DISCARD, 0, 0, gaps[channel][index].record, 0, no_item()));
      while (gaps[channel][index].seg.size() != 0) begin
        item = gaps[channel][index].seg.pop_front();
        if (item.kind == ELEM_GAP) rec_allocated[item.elem-int'(ELEM_GAP_BASE)] = 0;
        if (item.kind == ELEM_CTRL) ctrl_allocated[item.elem-int'(ELEM_CTRL_BASE)] = 0;
        discard_q.push_back(item);
      end
    end else if (pick < 86) begin
      // wide range behind the last gap
      if (!ctrl_valid) return;
      item = ctrl_item(take_ctrl());
      command =
          with_uop(command, make_uop(GOP_APPEND, 0, gaps[channel][open_gaps-1].record, 0, 0, item));
      model_append(channel, 0, open_gaps - 1, item);
    end else if (pick < 90) begin
      restart_channel(channel, ctrl_valid, 1, 1);
      sent = 1;
      return;
    end else begin
      gap_c gap;
      if (!rec_valid || (open_gaps == GAPS_PER_CHANNEL)) return;
      record = take_record();
      gap = new();
      gap.record = record;
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, written_delay)));
      command.cells = CELL_COUNT_W'(item.cells);
      gap.seg.push_back(item);
      command = with_uop(command, make_uop(GOP_OPEN, 0, 0, record, 0, item));
      gaps[channel].push_back(gap);
    end
    send(command);
    sent = 1;
  endtask

  task automatic random_run(int cycles, int load);
    longint stop;
    bit sent;
    stop = cycle + cycles;
    while (cycle < stop) begin
      if (stall) stalled_cycles++;
      else after_stall = 0;
      if ((!stall || (after_stall < STALL_LAG)) && init_done && ((cycle % 8) != 7) &&
          ($urandom_range(
              0, 99
          ) < load)) begin
        if (stall) after_stall++;
        random_op(ACTIVE[$urandom_range(0, NUM_ACTIVE-1)], sent);
        if (!sent) step();
      end else begin
        if ($urandom_range(0, 9) == 0) pipeline_read(ACTIVE[$urandom_range(0, NUM_ACTIVE-1)]);
        step();
      end
    end
  endtask

  function automatic bit lists_empty();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (release_q[channel].size() != 0) return 0;
    end
    foreach (discard_q[index]) begin
      if (discard_q[index].kind == ELEM_HELD) return 0;
    end
    return (expected_deq.size() == 0) && (frees.size() == 0) && !deq_valid;
  endfunction

  // every open gap becomes a marker and everything leaves
  // with the lists empty the unit must report idle, so its clock can stop
  task automatic check_quiet();
    longint gated_before;
    int waited = 0;
    while (unit_busy) begin
      waited++;
      if (waited > QUIET_LIMIT)
        $fatal(1, "cycle %0d: still busy %0d cycles after the drain", cycle, waited);
      step();
    end
    gated_before = gated_cycles;
    repeat (QUIET_CYCLES) step();
    if (gating && (gated_cycles - gated_before < QUIET_CYCLES / 2)) begin
      $fatal(1, "cycle %0d: clock gated in %0d of %0d idle cycles", cycle,
             gated_cycles - gated_before, QUIET_CYCLES);
    end
  endtask

  task automatic drain();
    longint limit;
    for (int index = 0; index < NUM_ACTIVE; index++) begin
      if (gaps[ACTIVE[index]].size() != 0) restart_channel(ACTIVE[index], 0, 0);
    end
    for (int index = 0; index < NUM_ACTIVE; index++) busy_force[ACTIVE[index]] = 0;
    limit = cycle + DRAIN_CYCLES;
    while (!lists_empty()) begin
      if (cycle > limit) $fatal(1, "cycle %0d: lists did not drain", cycle);
      step();
    end
    repeat (20) step();
    check_quiet();
    discard_q.delete();
    if (int'(free_records) != NUM_GAP_RECORDS)
      $fatal(1, "cycle %0d: %0d gap records free after the drain", cycle, free_records);
    if (int'(freed_total) != (freed_sum & 16'hFFFF))
      $fatal(1, "cycle %0d: freed total %0d, model has %0d", cycle, freed_total, freed_sum);
    for (int index = 0; index < NUM_ACTIVE; index++) begin
      pipeline_read(ACTIVE[index]);
      step();
      step();
      if (int'(pop_count) != (pops[ACTIVE[index]] & 16'hFFFF))
        $fatal(
            1,
            "cycle %0d: channel %0d pop count %0d, model has %0d",
            cycle,
            ACTIVE[index],
            pop_count,
            pops[ACTIVE[index]]
        );
    end
  endtask

  // every control element is offered again once all are back
  task automatic check_ctrl_pool();
    bit seen[NUM_CTRL_ELEMS];
    int count;
    longint limit;
    count = 0;
    limit = cycle + 1000;
    while (count < NUM_CTRL_ELEMS) begin
      if (cycle > limit) $fatal(1, "cycle %0d: only %0d control elements offered", cycle, count);
      if (ctrl_valid) begin
        if (seen[ctrl]) $fatal(1, "cycle %0d: control element %0d offered twice", cycle, ctrl);
        seen[ctrl] = 1;
        void'(take_ctrl());
        count++;
      end
      step();
    end
    repeat (4) step();
    if (ctrl_valid) $fatal(1, "cycle %0d: a 65th control element was offered", cycle);
  endtask

  function automatic void clear_model();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      release_q[channel].delete();
      gaps[channel].delete();
      pops[channel] = 0;
      freed[channel] = 0;
      busy_until[channel] = 0;
      busy_force[channel] = 0;
    end
    discard_q.delete();
    for (int record = 0; record < NUM_GAP_RECORDS; record++) begin
      rec_allocated[record] = 0;
      rec_last_tag[record]  = '0;
    end
    for (int index = 0; index < NUM_CTRL_ELEMS; index++) ctrl_allocated[index] = 0;
    for (int first_cell = 0; first_cell < NUM_CELLS; first_cell++) begin
      cell_busy[first_cell] = 0;
      written_bits[first_cell] = 0;
    end
    unwritten.delete();
    recent_cells.delete();
    frees.delete();
    expected_deq.delete();
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      staging[class_index] = 0;
      room_block[class_index] = 0;
    end
    freed_sum = 0;
    read_pending = 0;
  endfunction

  // reset, then a read in the first cycle after it and a command in the first cycle it is taken
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    rec_take = 1'b0;
    ctrl_take = 1'b0;
    ctrl_second_take = 1'b0;
    rd_valid = 1'b0;
    free_valid = 1'b0;
    deq_ready = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_model();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) direct_busy[channel] = 1'b0;
    rel_room = '1;
    rst_n = 1'b1;
    @(negedge clk);
    if (!stall || rec_valid || ctrl_valid || rel_valid || deq_valid)
      $fatal(1, "cycle %0d: unit active in the first cycle after reset", cycle);
    pipeline_read(ACTIVE[$urandom_range(0, NUM_ACTIVE-1)]);
    step();
    if ((pop_count != '0) || (freed_cells != '0) || (freed_total != '0))
      $fatal(1, "cycle %0d: counts not clear after reset", cycle);
    while (stall) step();
    begin
      bit sent;
      sent = 0;
      while (!sent) begin
        random_op(ACTIVE[$urandom_range(0, NUM_ACTIVE-1)], sent);
        if (!sent) step();
      end
    end
  endtask

  function automatic void set_rates(int busy, int room, int deq, int write_delay, int free_wait);
    busy_rate = busy;
    room_rate = room;
    deq_rate  = deq;
    // a rate of zero means room everywhere, whatever the toggles before left blocked
    if (room == 0) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        room_block[class_index] = 1'b0;
      end
    end
    written_delay = write_delay;
    free_delay = free_wait;
  endfunction

  task automatic append_held(int channel, int first_cell, int delay);
    gap_cmd_t command;
    item_t item;
    wait_ready();
    if (cell_busy[first_cell]) $fatal(1, "directed case wants cell %0d, which is busy", first_cell);
    cell_busy[first_cell] = 1;
    cell_channel[first_cell] = channel;
    cell_cells[first_cell] = 1;
    written_bits[first_cell] = 0;
    written_due[first_cell] = cycle + delay;
    unwritten.push_back(first_cell);
    item = held_item(channel, first_cell);
    command = new_cmd(channel, item.cells);
    command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
    model_append(channel, 1, 0, item);
    send(command);
  endtask

  task automatic append_ctrl(int channel, output int elem);
    gap_cmd_t command;
    item_t item;
    wait_ready();
    while (!ctrl_valid) step();
    item = ctrl_item(take_ctrl());
    elem = item.elem;
    command = new_cmd(channel, 0);
    command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
    model_append(channel, 1, 0, item);
    send(command);
  endtask

  task automatic settle();
    longint limit;
    limit = cycle + DRAIN_CYCLES;
    while (!lists_empty()) begin
      if (cycle > limit) $fatal(1, "cycle %0d: directed case did not drain", cycle);
      step();
    end
  endtask

  // release rate with every head written and room everywhere
  task automatic test_throughput();
    longint start;
    int total;
    set_rates(0, 0, 100, 0, 2);
    drain_rate = 100;
    // the command after reset may hold one of the cells named below
    drain();
    for (int index = 0; index < NUM_ACTIVE; index++) busy_force[ACTIVE[index]] = 1;
    for (int round = 0; round < 24; round++) begin
      for (int index = 0; index < NUM_ACTIVE; index++) begin
        append_held(ACTIVE[index], 4096 + (round * NUM_ACTIVE) + index, 0);
      end
    end
    repeat (8) step();
    total = released;
    start = cycle;
    for (int index = 0; index < NUM_ACTIVE; index++) busy_force[ACTIVE[index]] = 0;
    settle();
    release_rate_many = real'(released - total) / real'(cycle - start);
    repeat (8) step();

    busy_force[ACTIVE[0]] = 1;
    for (int round = 0; round < 48; round++) append_held(ACTIVE[0], 5000 + round, 0);
    repeat (8) step();
    total = released;
    start = cycle;
    busy_force[ACTIVE[0]] = 0;
    settle();
    release_rate_one = real'(released - total) / real'(cycle - start);
    $display("release rate: %0.2f per cycle over %0d channels, %0.2f on one channel",
             release_rate_many, NUM_ACTIVE, release_rate_one);
    if ((release_rate_many < 0.8) || (release_rate_one < 0.25))
      $fatal(1, "release rate below one pop per cycle over many channels");
    drain_rate = 60;
  endtask

  // an append arrives in the cycle the only element is popped
  task automatic test_append_at_pop();
    int channel;
    channel = 63;
    set_rates(0, 0, 100, 0, 4);
    for (int offset = 0; offset < 12; offset++) begin
      int first;
      int second;
      longint arrival;
      first  = 100 + offset;
      second = 300 + offset;
      append_held(channel, first, 0);
      repeat (offset) step();
      append_held(channel, second, 0);
      arrival = last_arrival;
      settle();
      repeat (2) step();
      if (pop_period[first] == arrival) hits_append_at_pop++;
    end
    if (hits_append_at_pop == 0) $fatal(1, "no append met the last pop");
  endtask

  // a cell popped on one channel is reused by another while the first links through its anchor
  task automatic test_cell_reuse();
    set_rates(0, 0, 100, 0, 1);
    append_held(5, 40, 0);
    settle();
    repeat (4) step();
    if (cell_busy[40]) $fatal(1, "cell 40 not freed");
    append_held(9, 40, 0);
    append_held(5, 200, 0);
    append_held(9, 90, 0);
    append_held(5, 201, 0);
    settle();
    if ((pops[5] != 3) || (pops[9] != 2))
      $fatal(1, "cell reuse: pops %0d and %0d", pops[5], pops[9]);
  endtask

  // a queued lost range is popped in the cycle a second one is appended
  task automatic test_marker_at_pop();
    set_rates(0, 0, 100, 0, 4);
    for (int offset = 0; offset < 12; offset++) begin
      int first;
      int second;
      longint arrival;
      append_ctrl(448, first);
      repeat (offset) step();
      append_ctrl(448, second);
      arrival = last_arrival;
      settle();
      repeat (2) step();
      if (pop_period[first] == arrival) hits_ctrl_at_pop++;
    end
    if (hits_ctrl_at_pop == 0) $fatal(1, "no second lost range met the pop of the first");
  endtask

  // a channel waiting for its payload or its direct delivery never holds up another
  task automatic test_waiting_channel();
    int pops_before;
    int waiting_before;
    set_rates(0, 0, 100, 0, 4);
    waiting_before  = pops[7];
    chan_class[7]   = 2'd1;
    chan_class[100] = 2'd1;
    append_held(7, 1000, 3000);
    append_held(7, 1001, 0);
    pops_before = pops[100];
    for (int index = 0; index < 40; index++) begin
      append_held(100, 2000 + index, $urandom_range(0, 8));
      repeat ($urandom_range(0, 4)) step();
    end
    repeat (300) step();
    if ((pops[100] - pops_before) != 40) $fatal(1, "channel 100 waited behind an unwritten head");
    if (pops[7] != waiting_before) $fatal(1, "channel 7 released an unwritten head");
    written_due[1000] = cycle;
    settle();

    busy_force[7] = 1;
    append_held(7, 1002, 0);
    pops_before = pops[100];
    for (int index = 0; index < 40; index++) begin
      append_held(100, 2100 + index, $urandom_range(0, 8));
      repeat ($urandom_range(0, 4)) step();
    end
    repeat (300) step();
    if ((pops[100] - pops_before) != 40) $fatal(1, "channel 100 waited behind a busy channel");
    if (pops[7] != (waiting_before + 2))
      $fatal(1, "channel 7 released while its direct delivery was outstanding");
    busy_force[7] = 0;
    settle();
  endtask

  // four gaps become markers, then a session start and the first packet, in one command
  task automatic test_restart();
    int channel;
    int pops_before;
    channel = 256;
    pops_before = pops[channel];
    set_rates(5, 5, 80, 20, 8);
    while (gaps[channel].size() < GAPS_PER_CHANNEL) begin
      gap_cmd_t command;
      gap_c gap;
      item_t item;
      wait_ready();
      while (!rec_valid) step();
      gap = new();
      gap.record = take_record();
      item = held_item(channel, alloc_cell(channel, $urandom_range(0, 20)));
      gap.seg.push_back(item);
      command = new_cmd(channel, item.cells);
      command = with_uop(command, make_uop(GOP_OPEN, 0, 0, gap.record, 0, item));
      gaps[channel].push_back(gap);
      send(command);
      repeat (2) begin
        item = held_item(channel, alloc_cell(channel, $urandom_range(0, 20)));
        command = new_cmd(channel, item.cells);
        wait_ready();
        command = with_uop(command, make_uop(GOP_APPEND, 0, gap.record, 0, 0, item));
        model_append(channel, 0, gaps[channel].size() - 1, item);
        send(command);
      end
    end
    restart_channel(channel, 1, 1);
    settle();
    if ((pops[channel] - pops_before) != 18)
      $fatal(1, "restart released %0d elements, expected 18", pops[channel] - pops_before);
  endtask

  // Directed cases use channels outside the random set, so that no gap of the random runs sits
  // in front of theirs.

  // one queue fed a command every cycle while it pops, and read by the pipeline every cycle
  task automatic test_back_to_back();
    int channel;
    int pops_before;
    channel = 23;
    set_rates(0, 0, 100, 0, 2);
    pops_before = pops[channel];
    for (int round = 0; round < 3; round++) begin
      wait_ready();
      for (int index = 0; index < 16; index++) begin
        gap_cmd_t command;
        item_t item;
        item = held_item(channel, alloc_cell(channel, 0));
        command = new_cmd(channel, item.cells);
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
        if (!read_pending) pipeline_read(channel);
        send(command);
      end
      repeat (24) begin
        if (!read_pending) pipeline_read(channel);
        step();
      end
    end
    settle();
    if ((pops[channel] - pops_before) != 48) $fatal(1, "back-to-back appends lost an element");
    if (hits_pop_at_read == 0) $fatal(1, "no pop met a pipeline read of its channel");
  endtask

  // A lone element on an idle queue pops at the minimum distance from its command, three
  // cycles for a control element and one more for the written check of a held packet.
  task automatic test_first_pop();
    int channel;
    set_rates(0, 0, 100, 0, 2);
    channel = 22;
    for (int round = 0; round < 4; round++) begin
      longint arrival;
      int cell_index;
      int elem;
      wait_ready();
      cell_index = alloc_cell(channel, 0);
      begin
        gap_cmd_t command;
        item_t item;
        item = held_item(channel, cell_index);
        command = new_cmd(channel, item.cells);
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
        send(command);
      end
      arrival = last_arrival;
      settle();
      if ((pop_period[cell_index] - arrival) != 4)
        $fatal(
            1, "lone packet popped %0d cycles after its command", pop_period[cell_index] - arrival
        );
      append_ctrl(channel, elem);
      arrival = last_arrival;
      settle();
      repeat (4) step();
      if ((pop_period[elem] - arrival) != 3)
        $fatal(
            1,
            "lone control element popped %0d cycles after its command",
            pop_period[elem] - arrival
        );
    end
  endtask

  // The held packets of eight ports miss their written check together and are written one a
  // cycle in the order of their appends, as dfh_buf writes their last rows. A head written in
  // cycle w is checked in w, flagged and picked in w + 1, popped in w + 2 and released in w + 3.
  task automatic test_written_burst();
    int first_cell[8];
    set_rates(0, 0, 100, 0, 2);
    for (int index = 0; index < 8; index++) begin
      first_cell[index] = 3000 + 16 * index;
      append_held(300 + 8 * index, first_cell[index], 6);
    end
    settle();
    for (int index = 0; index < 8; index++) begin
      if ((pop_period[first_cell[index]] - written_due[first_cell[index]]) > 3)
        $fatal(
            1,
            "head of channel %0d released %0d cycles after its written bit",
            300 + 8 * index,
            pop_period[first_cell[index]] - written_due[first_cell[index]]
        );
    end
  endtask

  // two gaps of one channel changed by back-to-back decisions, then closed in order
  task automatic test_two_records();
    int channel;
    int records[2];
    int pops_before;
    channel = 20;
    set_rates(0, 0, 100, 0, 2);
    pops_before = pops[channel];
    wait_ready();
    for (int index = 0; index < 2; index++) begin
      gap_cmd_t command;
      gap_c gap;
      while (!rec_valid) step();
      gap = new();
      gap.record = take_record();
      records[index] = gap.record;
      command = new_cmd(channel, 0);
      command = with_uop(command, make_uop(GOP_OPEN, 0, 0, gap.record, 0, no_item()));
      gaps[channel].push_back(gap);
      send(command);
    end
    wait_ready();
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 2; index++) begin
        gap_cmd_t command;
        item_t item;
        item = held_item(channel, alloc_cell(channel, 0));
        command = new_cmd(channel, item.cells);
        if (round % 2 == 0) begin
          command = with_uop(command, make_uop(GOP_PREPEND, 0, 0, records[index], 0, item));
          gaps[channel][index].seg.push_front(item);
        end else begin
          command = with_uop(command, make_uop(GOP_APPEND, 0, records[index], 0, 0, item));
          model_append(channel, 0, index, item);
        end
        send(command);
      end
    end
    for (int index = 0; index < 2; index++) begin
      gap_cmd_t command;
      gap_c gap;
      item_t item;
      gap = gaps[channel][0];
      item = held_item(channel, alloc_cell(channel, 0));
      rec_allocated[gap.record] = 0;
      command = new_cmd(channel, item.cells);
      command = with_uop(command, make_uop(GOP_CLOSE, 1, 0, gap.record, 0, item));
      model_append(channel, 1, 0, item);
      model_splice(channel, 1, 0, gap);
      gaps[channel].delete(0);
      send(command);
    end
    settle();
    if ((pops[channel] - pops_before) != 14) $fatal(1, "two-record case lost an element");
  endtask

  // a split and, in the next cycle, a close of the record that was split
  task automatic test_split_close();
    int channel;
    channel = 21;
    set_rates(0, 0, 100, 0, 2);
    for (int round = 0; round < 4; round++) begin
      gap_cmd_t command;
      gap_c gap;
      gap_c upper;
      item_t item;
      int upper_record;
      wait_ready();
      while (!rec_valid) step();
      gap = new();
      gap.record = take_record();
      item = held_item(channel, alloc_cell(channel, 0));
      gap.seg.push_back(item);
      command = new_cmd(channel, item.cells);
      command = with_uop(command, make_uop(GOP_OPEN, 0, 0, gap.record, 0, item));
      gaps[channel].push_back(gap);
      send(command);
      while (!rec_valid || stall) step();
      upper_record = take_record();
      item = held_item(channel, alloc_cell(channel, 0));
      command = new_cmd(channel, item.cells);
      command = with_uop(command, make_uop(GOP_SPLIT, 0, 0, gap.record, upper_record, item));
      upper = new();
      upper.record = upper_record;
      upper.seg = gap.seg;
      gap.seg.delete();
      gap.seg.push_back(item);
      gaps[channel].insert(1, upper);
      send(command);
      item = held_item(channel, alloc_cell(channel, 0));
      rec_allocated[gap.record] = 0;
      command = new_cmd(channel, item.cells);
      command = with_uop(command, make_uop(GOP_CLOSE, 1, 0, gap.record, 0, item));
      model_append(channel, 1, 0, item);
      model_splice(channel, 1, 0, gap);
      gaps[channel].delete(0);
      if (!stall) hits_split_close++;
      send(command);
      wait_ready();
      gap = gaps[channel][0];
      item = marker_item(gap.record);
      command = new_cmd(channel, 0);
      command = with_uop(command, make_uop(GOP_CLOSE, 1, 0, gap.record, 0, item));
      model_append(channel, 1, 0, item);
      model_splice(channel, 1, 0, gap);
      gaps[channel].delete(0);
      send(command);
      settle();
    end
    if (hits_split_close == 0) $fatal(1, "no close followed its split in the next cycle");
  endtask

  // Thirty-two channels each reorder groups of eight packets into an open, three splits and four
  // closes by direct deliveries, at the line rate of minimum frames. A split costs one command
  // cycle, so the queue keeps up.
  task automatic test_split_rate();
    int phase[32];
    int sent_commands;
    int stalled;
    int next;
    set_rates(0, 0, 100, 0, 2);
    for (int index = 0; index < 32; index++) phase[index] = 0;
    sent_commands = 0;
    stalled = 0;
    next = 0;
    wait_ready();
    while (sent_commands < 2048) begin
      if (stall) stalled++;
      if (((cycle % 8) != 7) && ($urandom_range(0, 99) < 89) && rec_valid && !stall) begin
        gap_cmd_t command;
        item_t item;
        int channel;
        int open_gaps;
        // channels join one by one, so that their groups do not run in step
        if ((next * 9) > sent_commands) next = 0;
        channel = 24 + next;
        open_gaps = gaps[channel].size();
        item = no_item();
        command = new_cmd(channel, 0);
        if (phase[next] < 4) begin
          item = held_item(channel, alloc_cell(channel, 0));
          command = new_cmd(channel, item.cells);
        end
        if (phase[next] == 0) begin
          gap_c gap;
          gap = new();
          gap.record = take_record();
          gap.seg.push_back(item);
          command = with_uop(command, make_uop(GOP_OPEN, 0, 0, gap.record, 0, item));
          gaps[channel].push_back(gap);
        end else if (phase[next] < 4) begin
          gap_c upper;
          upper = new();
          upper.record = take_record();
          command = with_uop(
              command,
              make_uop(
                  GOP_SPLIT, 0, 0, gaps[channel][open_gaps-1].record, upper.record, item)
          );
          upper.seg = gaps[channel][open_gaps-1].seg;
          gaps[channel][open_gaps-1].seg.delete();
          gaps[channel][open_gaps-1].seg.push_back(item);
          gaps[channel].push_back(upper);
        end else begin
          gap_c gap;
          gap = gaps[channel][0];
          rec_allocated[gap.record] = 0;
          command = new_cmd(channel, 0);
          command = with_uop(command, make_uop(GOP_CLOSE, 1, 0, gap.record, 0, no_item()));
          model_splice(channel, 1, 0, gap);
          gaps[channel].delete(0);
        end
        phase[next] = (phase[next] + 1) % 8;
        next = (next + 1) % 32;
        sent_commands++;
        send(command);
      end else begin
        step();
      end
    end
    for (int index = 0; index < 32; index++) begin
      if (gaps[24+index].size() != 0) restart_channel(24 + index, 0, 0);
    end
    settle();
    if (stalled != 0) $fatal(1, "split pattern at line rate raised o_stall in %0d cycles", stalled);
  endtask

  // Session changes in consecutive pipeline slots, each taking a session start and a lost range.
  // Both offers must stand in every slot while the pool holds two elements, and the last
  // element is offered alone. The commands follow once the takes are done.
  task automatic take_ctrl_run(int pairs, bit single_first, ref item_t items[$]);
    if (single_first) begin
      if (!ctrl_valid) $fatal(1, "cycle %0d: no control element offered", cycle);
      items.push_back(ctrl_item(take_ctrl()));
      step();
    end
    for (int pair = 0; pair < pairs; pair++) begin
      int free_count;
      free_count = 0;
      for (int index = 0; index < NUM_CTRL_ELEMS; index++)
      free_count += int'(!ctrl_allocated[index]);
      if (!ctrl_valid || (!ctrl_second_valid && (free_count >= 2)))
        $fatal(
            1,
            "cycle %0d: slot %0d of a run found %0d of 2 control elements with %0d free",
            cycle,
            pair,
            int'(ctrl_valid) + int'(ctrl_second_valid),
            free_count
        );
      if (ctrl_second_valid && (ctrl_second == ctrl))
        $fatal(1, "cycle %0d: both offers name control element %0d", cycle, ctrl);
      items.push_back(ctrl_item(take_ctrl()));
      if (ctrl_second_valid) items.push_back(ctrl_item(take_ctrl_second()));
      step();
    end
  endtask

  task automatic append_ctrl_pairs(ref item_t items[$]);
    int next;
    next = 0;
    while (items.size() != 0) begin
      gap_cmd_t command;
      int channel;
      channel = ACTIVE[next%6];
      next++;
      command = new_cmd(channel, 0);
      for (int index = 0; (index < 2) && (items.size() != 0); index++) begin
        item_t item;
        item = items.pop_front();
        item.arrival = cycle + 1;
        command = with_uop(command, make_uop(GOP_APPEND, 1, 0, 0, 0, item));
        model_append(channel, 1, 0, item);
      end
      wait_ready();
      send(command);
    end
  endtask

  task automatic test_ctrl_pairs();
    item_t items[$];
    set_rates(0, 0, 100, 0, 4);
    drain();
    for (int round = 0; round < 4; round++) begin
      take_ctrl_run(6, round[0], items);
      repeat (round) step();
      take_ctrl_run(3, 0, items);
      append_ctrl_pairs(items);
      settle();
    end

    // the whole pool in one run, the last element alone
    drain();
    take_ctrl_run(31, 1, items);
    if (!ctrl_valid || ctrl_second_valid)
      $fatal(1, "cycle %0d: the last control element is not offered alone", cycle);
    items.push_back(ctrl_item(take_ctrl()));
    step();
    repeat (2) step();
    if (ctrl_valid || ctrl_second_valid)
      $fatal(1, "cycle %0d: a control element offered from an empty pool", cycle);
    append_ctrl_pairs(items);
    drain();
  endtask

  // classes of busy channels change while their elements pop
  task automatic test_class_change();
    set_rates(3, 3, 90, 10, 6);
    class_changing = 1;
    for (int round = 0; round < 40; round++) begin
      int channel;
      bit sent;
      channel = ACTIVE[$urandom_range(0, NUM_ACTIVE-1)];
      class_before[channel] = chan_class[channel];
      chan_class[channel] = CLASS_W'($urandom_range(0, NUM_CLASSES - 1));
      repeat (50) begin
        wait_ready();
        random_op(ACTIVE[$urandom_range(0, NUM_ACTIVE-1)], sent);
        if (!sent) step();
      end
    end
    drain();
    class_changing = 0;
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gating=%d", gating)) gating = 1'b1;
    void'($urandom(seed));
    cycle = 0;
    idle_open = 1'b1;
    gated_cycles = 0;
    group_gated_cycles = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    rec_take = 1'b0;
    ctrl_take = 1'b0;
    ctrl_second_take = 1'b0;
    rd_valid = 1'b0;
    rd_channel = '0;
    deq_ready = 1'b0;
    free_valid = 1'b0;
    free = '0;
    rel_room = '1;
    direct_busy = '0;
    released = 0;
    released_markers = 0;
    released_ctrl = 0;
    discarded = 0;
    commands = 0;
    steps = 0;
    read_checks = 0;
    hits_append_at_pop = 0;
    hits_pop_at_read = 0;
    hits_fetch_at_append = 0;
    hits_split_close = 0;
    class_changing = 0;
    hits_ctrl_at_pop = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chan_class[channel] = CLASS_W'($urandom_range(0, NUM_CLASSES - 1));
      chan_stream[channel] = 1'($urandom_range(0, 1));
      chan_ring_en[channel] = 1'($urandom_range(0, 1));
      chan_ring[channel] = RING_W'($urandom_range(0, NUM_RINGS - 1));
    end
    set_rates(5, 5, 80, 20, 8);
    drain_rate = 60;
    after_stall = 0;
    stalled_cycles = 0;
    max_queued = 0;
    shortest_wait = WATCHDOG_CYCLES;

    do_reset(4);
    test_throughput();
    test_append_at_pop();
    test_cell_reuse();
    test_marker_at_pop();
    test_waiting_channel();
    test_restart();
    test_back_to_back();
    test_first_pop();
    test_written_burst();
    test_two_records();
    test_split_close();
    test_split_rate();
    test_ctrl_pairs();
    if (hits_fetch_at_append == 0) $fatal(1, "no fetch met an append to its queue");
    drain();
    test_class_change();

    set_rates(8, 10, 70, 40, 12);
    random_run(20_000, 80);
    do_reset(3);
    set_rates(3, 3, 90, 10, 6);
    random_run(40_000, 90);
    drain();
    set_rates(15, 30, 40, 80, 30);
    random_run(30_000, 60);
    drain();

    // sparse commands, so that most of them meet a stopped clock
    set_rates(5, 5, 80, 20, 8);
    random_run(30_000, 2);
    drain();
    check_ctrl_pool();

    $display("commands %0d steps %0d released %0d markers %0d control %0d discarded %0d reads %0d",
             commands, steps, released, released_markers, released_ctrl, discarded, read_checks);
    $display("append at pop %0d, lost range at pop %0d, cycles with o_stall %0d, most queued %0d",
             hits_append_at_pop, hits_ctrl_at_pop, stalled_cycles, max_queued);
    $display("shortest command to pop %0d cycles", shortest_wait);
    $display("pop at pipeline read %0d, fetch at append %0d, split then close %0d",
             hits_pop_at_read, hits_fetch_at_append, hits_split_close);
    $display("unit clock gated in %0d cycles, group clocks in %0d group-cycles", gated_cycles,
             group_gated_cycles);
    if ((released_markers == 0) || (released_ctrl == 0) || (discarded == 0))
      $fatal(1, "a case class was never exercised");
    if (gating && ((gated_cycles == 0) || (group_gated_cycles == 0)))
      $fatal(1, "clock gating was never exercised");
    $display("PASS");
    $finish;
  end

endmodule
