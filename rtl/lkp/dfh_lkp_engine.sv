module dfh_lkp_engine
  import dfh_pkg::*;
  import dfh_lkp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // no lookup reads the ways in this cycle
    input logic i_ram_free,

    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  lkp_cmd_t          i_cmd,
    output logic              o_reply_valid,
    output lkp_reply_t        o_reply,
    output logic       [11:0] o_entries,

    // way access
    output logic       [    LKP_WAYS-1:0]                   o_rd_en,
    output logic       [    LKP_WAYS-1:0][LKP_BUCKET_W-1:0] o_rd_bucket,
    input  logic       [    LKP_WAYS-1:0][   LKP_ROW_W-1:0] i_rd_row,
    output logic       [    LKP_WAYS-1:0]                   o_wr_en,
    output logic       [LKP_BUCKET_W-1:0]                   o_wr_bucket,
    output logic                                            o_wr_slot,
    output lkp_entry_t                                      o_wr_entry,

    // stash, compared by every lookup
    output lkp_entry_t [LKP_STASH-1:0] o_stash
);

  typedef enum logic [4:0] {
    ENG_IDLE,
    ENG_KEY_HASH,
    ENG_KEY_READ,
    ENG_KEY_CHECK,
    ENG_DECIDE,
    ENG_WRITE,
    ENG_BFS_READ,
    ENG_BFS_CHECK,
    ENG_BFS_HASH,
    ENG_BFS_ADD,
    ENG_FALLBACK,
    ENG_PATH,
    ENG_MOVE_READ,
    ENG_MOVE_LATCH,
    ENG_MOVE_WRITE,
    ENG_MOVE_LAST
  } engine_state_e;

  // one bucket of the search tree, reached from slot parent_slot of its parent
  typedef struct packed {
    logic                    way;
    logic [LKP_BUCKET_W-1:0] bucket;
    logic [LKP_VERTEX_W-1:0] parent;
    logic                    parent_slot;
    logic [LKP_DEPTH_W-1:0]  depth;
  } vertex_t;

  localparam int PATH_STEPS = LKP_MAX_DEPTH + 1;
  localparam int VERTEX_COUNT_W = LKP_VERTEX_W + 1;

  engine_state_e state_r, state_nxt;
  lkp_cmd_t cmd_r, cmd_nxt;
  logic [11:0] entries_r, entries_nxt;
  lkp_entry_t [LKP_STASH-1:0] stash_r, stash_nxt;
  logic reply_valid_r, reply_valid_nxt;
  lkp_reply_t reply_r, reply_nxt;

  // one hash pipeline, two keys in a row, the first bucket three cycles after its key
  lkp_key_t hash_key_r, hash_key_nxt;
  logic hash_way_r, hash_way_nxt;
  logic [LKP_MIX_W-1:0] hash_mix_r;
  logic hash_mix_way_r;
  logic [LKP_BUCKET_W-1:0] hash_bucket_r;
  lkp_key_t second_key_r, second_key_nxt;
  logic second_way_r, second_way_nxt;
  logic [1:0] wait_r, wait_nxt;

  // command key lookup
  logic [LKP_WAYS-1:0][LKP_BUCKET_W-1:0] key_bucket_r, key_bucket_nxt;
  logic [LKP_WAYS-1:0][LKP_SLOTS-1:0] match_r, match_nxt;
  logic [LKP_WAYS-1:0][LKP_SLOTS-1:0] empty_r, empty_nxt;
  logic [LKP_STASH-1:0] stash_match_r, stash_match_nxt;
  lkp_value_t found_value_r, found_value_nxt;

  // single write target
  logic target_way_r, target_way_nxt;
  logic [LKP_BUCKET_W-1:0] target_bucket_r, target_bucket_nxt;
  logic target_slot_r, target_slot_nxt;
  lkp_entry_t target_entry_r, target_entry_nxt;
  logic target_insert_r, target_insert_nxt;

  // path search
  vertex_t [LKP_VERTICES-1:0] vertex_r, vertex_nxt;
  logic [VERTEX_COUNT_W-1:0] vertex_count_r, vertex_count_nxt;
  logic [LKP_VERTEX_W-1:0] head_r, head_nxt;
  logic [LKP_SLOTS-1:0][LKP_BUCKET_W-1:0] child_bucket_r, child_bucket_nxt;
  logic child_slot_r, child_slot_nxt;

  // path, step 0 at a bucket of the new key
  logic [PATH_STEPS-1:0] path_way_r, path_way_nxt;
  logic [PATH_STEPS-1:0][LKP_BUCKET_W-1:0] path_bucket_r, path_bucket_nxt;
  logic [PATH_STEPS-1:0] path_slot_r, path_slot_nxt;
  logic [LKP_DEPTH_W-1:0] path_len_r, path_len_nxt;
  logic [LKP_DEPTH_W-1:0] step_r, step_nxt;
  logic cursor_slot_r, cursor_slot_nxt;
  logic [LKP_STASH_W-1:0] temp_r, temp_nxt;
  lkp_entry_t hold_r, hold_nxt;

  // decoded rows
  lkp_entry_t [LKP_WAYS-1:0][LKP_SLOTS-1:0] row_entry;
  always_comb begin
    for (int way = 0; way < LKP_WAYS; way++) begin
      for (int slot = 0; slot < LKP_SLOTS; slot++) begin
        row_entry[way][slot] = i_rd_row[way][slot*LKP_ENTRY_W+:LKP_ENTRY_W];
      end
    end
  end

  // free stash entries
  logic [  LKP_STASH-1:0] stash_free;
  logic [LKP_STASH_W-1:0] stash_free_index;
  logic [  LKP_STASH_W:0] stash_free_count;
  always_comb begin
    stash_free_index = '0;
    stash_free_count = '0;
    for (int index = LKP_STASH - 1; index >= 0; index--) begin
      stash_free[index] = !stash_r[index].valid;
      if (stash_free[index]) begin
        stash_free_index = LKP_STASH_W'(index);
        stash_free_count = stash_free_count + 1'b1;
      end
    end
  end

  // command key against the rows just read and the stash
  logic [LKP_WAYS-1:0][LKP_SLOTS-1:0] row_match;
  logic [LKP_STASH-1:0] stash_match;
  lkp_value_t match_value;
  always_comb begin
    match_value = '0;
    for (int index = 0; index < LKP_STASH; index++) begin
      stash_match[index] = stash_r[index].valid && (stash_r[index].key == cmd_r.key);
      if (stash_match[index]) begin
        match_value = stash_r[index].value;
      end
    end
    for (int way = 0; way < LKP_WAYS; way++) begin
      for (int slot = 0; slot < LKP_SLOTS; slot++) begin
        row_match[way][slot] = row_entry[way][slot].valid && (row_entry[way][slot].key == cmd_r.key);
        if (row_match[way][slot]) begin
          match_value = row_entry[way][slot].value;
        end
      end
    end
  end

  // first matching and first empty slot of the two buckets
  logic match_way;
  logic match_slot;
  logic empty_way;
  logic empty_slot;
  logic [LKP_STASH_W-1:0] match_stash_index;
  always_comb begin
    match_way  = 1'b0;
    match_slot = 1'b0;
    empty_way  = 1'b0;
    empty_slot = 1'b0;
    for (int way = LKP_WAYS - 1; way >= 0; way--) begin
      for (int slot = LKP_SLOTS - 1; slot >= 0; slot--) begin
        if (match_r[way][slot]) begin
          match_way  = way[0];
          match_slot = slot[0];
        end
        if (empty_r[way][slot]) begin
          empty_way  = way[0];
          empty_slot = slot[0];
        end
      end
    end
    match_stash_index = '0;
    for (int index = LKP_STASH - 1; index >= 0; index--) begin
      if (stash_match_r[index]) begin
        match_stash_index = LKP_STASH_W'(index);
      end
    end
  end

  // children of the vertex at the head, one per cycle, skipped when their bucket is a vertex
  vertex_t head_vertex;
  logic child_way;
  logic [LKP_BUCKET_W-1:0] child_bucket;
  logic child_seen;
  logic child_add;
  always_comb begin
    head_vertex = vertex_r[head_r];
    child_way = !head_vertex.way;
    child_bucket = child_bucket_r[child_slot_r];
    child_seen = 1'b0;
    for (int index = 0; index < LKP_VERTICES; index++) begin
      if ((VERTEX_COUNT_W'(index) < vertex_count_r) && (vertex_r[index].way == child_way) &&
          (vertex_r[index].bucket == child_bucket)) begin
        child_seen = 1'b1;
      end
    end
    child_add = !child_seen && (vertex_count_r < VERTEX_COUNT_W'(LKP_VERTICES));
  end

  // entry that the current move writes
  lkp_entry_t new_entry;
  lkp_entry_t carried_entry;
  always_comb begin
    new_entry = '{valid: 1'b1, key: cmd_r.key, value: cmd_r.value};
    carried_entry = (step_r == '0) ? new_entry : stash_r[temp_r];
  end

  // state machine, with one stash write per cycle
  logic stash_write;
  logic [LKP_STASH_W-1:0] stash_index;
  lkp_entry_t stash_entry;

  always_comb begin
    stash_write = 1'b0;
    stash_index = temp_r;
    stash_entry = '0;
    state_nxt = state_r;
    cmd_nxt = cmd_r;
    entries_nxt = entries_r;
    stash_nxt = stash_r;
    reply_valid_nxt = 1'b0;
    reply_nxt = reply_r;
    hash_key_nxt = hash_key_r;
    hash_way_nxt = hash_way_r;
    second_key_nxt = second_key_r;
    second_way_nxt = second_way_r;
    wait_nxt = (wait_r != '0) ? wait_r - 1'b1 : wait_r;
    key_bucket_nxt = key_bucket_r;
    match_nxt = match_r;
    empty_nxt = empty_r;
    stash_match_nxt = stash_match_r;
    found_value_nxt = found_value_r;
    target_way_nxt = target_way_r;
    target_bucket_nxt = target_bucket_r;
    target_slot_nxt = target_slot_r;
    target_entry_nxt = target_entry_r;
    target_insert_nxt = target_insert_r;
    vertex_nxt = vertex_r;
    vertex_count_nxt = vertex_count_r;
    head_nxt = head_r;
    child_bucket_nxt = child_bucket_r;
    child_slot_nxt = child_slot_r;
    path_way_nxt = path_way_r;
    path_bucket_nxt = path_bucket_r;
    path_slot_nxt = path_slot_r;
    path_len_nxt = path_len_r;
    step_nxt = step_r;
    cursor_slot_nxt = cursor_slot_r;
    temp_nxt = temp_r;
    hold_nxt = hold_r;

    o_cmd_ready = 1'b0;
    o_rd_en = '0;
    o_rd_bucket = key_bucket_r;
    o_wr_en = '0;
    o_wr_bucket = target_bucket_r;
    o_wr_slot = target_slot_r;
    o_wr_entry = target_entry_r;

    // second key of a pair enters the hash one cycle after the first
    if (wait_r == 2'd3) begin
      hash_key_nxt = second_key_r;
      hash_way_nxt = second_way_r;
    end

    case (state_r)
      ENG_IDLE: begin
        o_cmd_ready = i_init_done;
        if (i_cmd_valid && i_init_done) begin
          cmd_nxt = i_cmd;
          hash_key_nxt = i_cmd.key;
          hash_way_nxt = 1'b0;
          second_key_nxt = i_cmd.key;
          second_way_nxt = 1'b1;
          wait_nxt = 2'd3;
          state_nxt = ENG_KEY_HASH;
        end
      end

      ENG_KEY_HASH: begin
        if (wait_r == 2'd1) begin
          key_bucket_nxt[0] = hash_bucket_r;
        end
        if (wait_r == '0) begin
          key_bucket_nxt[1] = hash_bucket_r;
          state_nxt = ENG_KEY_READ;
        end
      end

      ENG_KEY_READ: begin
        if (i_ram_free) begin
          o_rd_en   = '1;
          state_nxt = ENG_KEY_CHECK;
        end
      end

      ENG_KEY_CHECK: begin
        match_nxt = row_match;
        stash_match_nxt = stash_match;
        found_value_nxt = match_value;
        for (int way = 0; way < LKP_WAYS; way++) begin
          for (int slot = 0; slot < LKP_SLOTS; slot++) begin
            empty_nxt[way][slot] = !row_entry[way][slot].valid;
          end
        end
        state_nxt = ENG_DECIDE;
      end

      ENG_DECIDE: begin
        state_nxt = ENG_IDLE;
        reply_nxt.value = '0;
        case (cmd_r.op)
          LKP_OP_SEARCH: begin
            reply_valid_nxt = 1'b1;
            if ((match_r != '0) || (stash_match_r != '0)) begin
              reply_nxt.status = LKP_STATUS_OK;
              reply_nxt.value  = found_value_r;
            end else begin
              reply_nxt.status = LKP_STATUS_NOT_FOUND;
            end
          end

          LKP_OP_DELETE: begin
            if (match_r != '0) begin
              target_way_nxt = match_way;
              target_bucket_nxt = key_bucket_r[match_way];
              target_slot_nxt = match_slot;
              target_entry_nxt = '0;
              target_insert_nxt = 1'b0;
              state_nxt = ENG_WRITE;
            end else if (stash_match_r != '0) begin
              stash_write = 1'b1;
              stash_index = match_stash_index;
              entries_nxt = entries_r - 1'b1;
              reply_valid_nxt = 1'b1;
              reply_nxt.status = LKP_STATUS_OK;
              reply_nxt.value = found_value_r;
            end else begin
              reply_valid_nxt  = 1'b1;
              reply_nxt.status = LKP_STATUS_NOT_FOUND;
            end
          end

          LKP_OP_INSERT: begin
            if ((match_r != '0) || (stash_match_r != '0)) begin
              reply_valid_nxt  = 1'b1;
              reply_nxt.status = LKP_STATUS_EXISTS;
              reply_nxt.value  = found_value_r;
            end else if (empty_r != '0) begin
              target_way_nxt = empty_way;
              target_bucket_nxt = key_bucket_r[empty_way];
              target_slot_nxt = empty_slot;
              target_entry_nxt = new_entry;
              target_insert_nxt = 1'b1;
              state_nxt = ENG_WRITE;
            end else begin
              for (int way = 0; way < LKP_WAYS; way++) begin
                vertex_nxt[way] = '{
                    way: way[0],
                    bucket: key_bucket_r[way],
                    parent: '0,
                    parent_slot: 1'b0,
                    depth: '0
                };
              end
              vertex_count_nxt = VERTEX_COUNT_W'(LKP_WAYS);
              head_nxt = '0;
              child_slot_nxt = 1'b0;
              state_nxt = ENG_BFS_READ;
            end
          end

          default: begin
            reply_valid_nxt  = 1'b1;
            reply_nxt.status = LKP_STATUS_OK;
          end
        endcase
      end

      ENG_WRITE: begin
        if (i_ram_free) begin
          o_wr_en[target_way_r] = 1'b1;
          reply_valid_nxt = 1'b1;
          reply_nxt.status = LKP_STATUS_OK;
          if (target_insert_r) begin
            entries_nxt = entries_r + 1'b1;
            reply_nxt.value = cmd_r.value;
          end else begin
            entries_nxt = entries_r - 1'b1;
            reply_nxt.value = found_value_r;
          end
          state_nxt = ENG_IDLE;
        end
      end

      // breadth-first search for a bucket with an empty slot, reads only
      ENG_BFS_READ: begin
        o_rd_bucket[head_vertex.way] = head_vertex.bucket;
        if (i_ram_free) begin
          o_rd_en[head_vertex.way] = 1'b1;
          state_nxt = ENG_BFS_CHECK;
        end
      end

      ENG_BFS_CHECK: begin
        if (!row_entry[head_vertex.way][0].valid || !row_entry[head_vertex.way][1].valid) begin
          cursor_slot_nxt = row_entry[head_vertex.way][0].valid;
          path_len_nxt = head_vertex.depth;
          state_nxt = ENG_PATH;
        end else if (head_vertex.depth < LKP_DEPTH_W'(LKP_MAX_DEPTH)) begin
          hash_key_nxt = row_entry[head_vertex.way][0].key;
          hash_way_nxt = child_way;
          second_key_nxt = row_entry[head_vertex.way][1].key;
          second_way_nxt = child_way;
          wait_nxt = 2'd3;
          state_nxt = ENG_BFS_HASH;
        end else begin
          head_nxt = head_r + 1'b1;
          state_nxt = (VERTEX_COUNT_W'(head_r) + 1'b1 < vertex_count_r) ? ENG_BFS_READ : ENG_FALLBACK;
        end
      end

      ENG_BFS_HASH: begin
        if (wait_r == 2'd1) begin
          child_bucket_nxt[0] = hash_bucket_r;
        end
        if (wait_r == '0) begin
          child_bucket_nxt[1] = hash_bucket_r;
          state_nxt = ENG_BFS_ADD;
        end
      end

      ENG_BFS_ADD: begin
        if (child_add) begin
          vertex_nxt[vertex_count_r[LKP_VERTEX_W-1:0]] = '{
              way: child_way,
              bucket: child_bucket,
              parent: head_r,
              parent_slot: child_slot_r,
              depth: head_vertex.depth + 1'b1
          };
          vertex_count_nxt = vertex_count_r + 1'b1;
        end
        child_slot_nxt = 1'b1;
        if (child_slot_r) begin
          child_slot_nxt = 1'b0;
          head_nxt = head_r + 1'b1;
          state_nxt = (VERTEX_COUNT_W'(head_r) + 1'b1 < vertex_count_nxt) ? ENG_BFS_READ :
              ENG_FALLBACK;
        end
      end

      // no path, the stash takes the key while one entry stays free for moves
      ENG_FALLBACK: begin
        reply_valid_nxt = 1'b1;
        reply_nxt.value = '0;
        if (stash_free_count >= 2) begin
          stash_write = 1'b1;
          stash_index = stash_free_index;
          stash_entry = new_entry;
          entries_nxt = entries_r + 1'b1;
          reply_nxt.status = LKP_STATUS_OK;
          reply_nxt.value = cmd_r.value;
        end else begin
          reply_nxt.status = LKP_STATUS_FULL;
        end
        state_nxt = ENG_IDLE;
      end

      // walk back from the vertex with the empty slot, the head following the parents
      ENG_PATH: begin
        path_way_nxt[head_vertex.depth] = head_vertex.way;
        path_bucket_nxt[head_vertex.depth] = head_vertex.bucket;
        path_slot_nxt[head_vertex.depth] = cursor_slot_r;
        cursor_slot_nxt = head_vertex.parent_slot;
        head_nxt = head_vertex.parent;
        if (head_vertex.depth == '0) begin
          step_nxt  = '0;
          temp_nxt  = stash_free_index;
          state_nxt = (path_len_r == '0) ? ENG_MOVE_LAST : ENG_MOVE_READ;
        end
      end

      // forward moves through one stash entry
      ENG_MOVE_READ: begin
        o_rd_bucket[path_way_r[step_r]] = path_bucket_r[step_r];
        if (i_ram_free) begin
          o_rd_en[path_way_r[step_r]] = 1'b1;
          state_nxt = ENG_MOVE_LATCH;
        end
      end

      ENG_MOVE_LATCH: begin
        hold_nxt = row_entry[path_way_r[step_r]][path_slot_r[step_r]];
        if (step_r == '0) begin
          stash_write = 1'b1;
          stash_entry = row_entry[path_way_r[step_r]][path_slot_r[step_r]];
        end
        state_nxt = ENG_MOVE_WRITE;
      end

      // the displaced entry enters the stash in the cycle its slot is overwritten. A lookup
      // compares the stash in the cycle it reads the ways, so it sees either the old row and
      // the old stash or both new, and finds every key of the path.
      ENG_MOVE_WRITE: begin
        o_wr_bucket = path_bucket_r[step_r];
        o_wr_slot   = path_slot_r[step_r];
        o_wr_entry  = carried_entry;
        if (i_ram_free) begin
          o_wr_en[path_way_r[step_r]] = 1'b1;
          if (step_r != '0) begin
            stash_write = 1'b1;
            stash_entry = hold_r;
          end
          step_nxt  = step_r + 1'b1;
          state_nxt = (step_r + 1'b1 < path_len_r) ? ENG_MOVE_READ : ENG_MOVE_LAST;
        end
      end

      ENG_MOVE_LAST: begin
        o_wr_bucket = path_bucket_r[path_len_r];
        o_wr_slot   = path_slot_r[path_len_r];
        o_wr_entry  = (path_len_r == '0) ? new_entry : stash_r[temp_r];
        if (i_ram_free) begin
          o_wr_en[path_way_r[path_len_r]] = 1'b1;
          stash_write = (path_len_r != '0);
          entries_nxt = entries_r + 1'b1;
          reply_valid_nxt = 1'b1;
          reply_nxt.status = LKP_STATUS_OK;
          reply_nxt.value = cmd_r.value;
          state_nxt = ENG_IDLE;
        end
      end

      default: state_nxt = ENG_IDLE;
    endcase

    if (stash_write) begin
      stash_nxt[stash_index] = stash_entry;
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      entries_r <= '0;
      reply_valid_r <= 1'b0;
      stash_r <= '0;
      wait_r <= '0;
    end else begin
      state_r <= state_nxt;
      entries_r <= entries_nxt;
      reply_valid_r <= reply_valid_nxt;
      stash_r <= stash_nxt;
      wait_r <= wait_nxt;
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    cmd_r <= cmd_nxt;
    reply_r <= reply_nxt;
    hash_key_r <= hash_key_nxt;
    hash_way_r <= hash_way_nxt;
    hash_mix_r <= lkp_mix(hash_way_r, hash_key_r);
    hash_mix_way_r <= hash_way_r;
    hash_bucket_r <= lkp_bucket(hash_mix_way_r, hash_mix_r);
    second_key_r <= second_key_nxt;
    second_way_r <= second_way_nxt;
    child_bucket_r <= child_bucket_nxt;
    child_slot_r <= child_slot_nxt;
    key_bucket_r <= key_bucket_nxt;
    match_r <= match_nxt;
    empty_r <= empty_nxt;
    stash_match_r <= stash_match_nxt;
    found_value_r <= found_value_nxt;
    target_way_r <= target_way_nxt;
    target_bucket_r <= target_bucket_nxt;
    target_slot_r <= target_slot_nxt;
    target_entry_r <= target_entry_nxt;
    target_insert_r <= target_insert_nxt;
    vertex_r <= vertex_nxt;
    vertex_count_r <= vertex_count_nxt;
    head_r <= head_nxt;
    path_way_r <= path_way_nxt;
    path_bucket_r <= path_bucket_nxt;
    path_slot_r <= path_slot_nxt;
    path_len_r <= path_len_nxt;
    step_r <= step_nxt;
    cursor_slot_r <= cursor_slot_nxt;
    temp_r <= temp_nxt;
    hold_r <= hold_nxt;
  end

  assign o_reply_valid = reply_valid_r;
  assign o_reply = reply_r;
  assign o_entries = entries_r;
  assign o_stash = stash_r;

`ifndef SYNTHESIS
  property p_ram_access_free;
    @(posedge i_clk) disable iff (!i_rst_n) ((o_rd_en != '0) || (o_wr_en != '0)) |-> i_ram_free;
  endproperty
  a_ram_access_free :
  assert property (p_ram_access_free);

  property p_one_write;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_wr_en
    );
  endproperty
  a_one_write :
  assert property (p_one_write);

  property p_no_command_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_cmd_ready;
  endproperty
  a_no_command_before_init :
  assert property (p_no_command_before_init);

  // a move always finds its stash entry free
  property p_temp_free;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ENG_PATH) |-> (stash_free != '0);
  endproperty
  a_temp_free :
  assert property (p_temp_free);

  property p_entries_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
        32'(entries_r) <= LKP_WAYS * LKP_BUCKETS * LKP_SLOTS + LKP_STASH;
  endproperty
  a_entries_bound :
  assert property (p_entries_bound);
`endif

endmodule
