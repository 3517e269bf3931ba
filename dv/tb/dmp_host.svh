// APB host driver and table programming

class dmp_report;
  static int errors;
  static int kinds[string];

  // Print the first few errors of each kind, told apart by their text without digits
  static function void error(longint cycle, string text);
    string kind = strip_digits(text);
    errors++;
    kinds[kind]++;
    if (kinds[kind] <= 4) $display("ERROR cycle %0d: %s", cycle, text);
    else if (kinds[kind] == 5)
      $display("ERROR cycle %0d: further errors like this not printed", cycle);
  endfunction

  // Drop numbers, hexadecimal ones included
  static function string strip_digits(string text);
    string result = "";
    int i = 0;
    while (i < text.len() && i < 80) begin
      if (text[i] == "0" && i + 1 < text.len() && text[i+1] == "x") begin
        i += 2;
        while (i < text.len() && (text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) i++;
      end else begin
        if (!(text[i] inside {["0" : "9"]})) result = {result, text.substr(i, i)};
        i++;
      end
    end
    return result;
  endfunction
endclass

// A place in the table: a way entry or a stash entry
typedef struct {
  bit in_stash;
  int way;
  int bucket;
  int slot;
  int index;
} location_t;

class dmp_host;
  virtual dmp_tb_if vif;
  bit bus_locked;
  longint last_access;
  int accesses;

  // Shadow of the table as the host programmed it
  entry_t shadow_way[2][NUM_BUCKETS][2];
  entry_t shadow_stash[STASH_ENTRIES];
  int moves;
  int stash_placements;
  int max_path;

  // Command latency from the CMD write to the first idle status read
  int commands;
  int latency_min;
  int latency_max;
  bit read_all_results;

  function new(virtual dmp_tb_if vif);
    this.vif = vif;
    latency_min = 1 << 30;
    clear_shadow();
  endfunction

  function void clear_shadow();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        for (int s = 0; s < 2; s++) shadow_way[w][b][s] = '{default: 0};
      end
    end
    foreach (shadow_stash[i]) shadow_stash[i] = '{default: 0};
  endfunction

  // Align to a falling edge, where every driver acts
  task sync();
    if ($time % 12500 != 0) @(negedge vif.clk);
  endtask

  task lock();
    sync();
    while (bus_locked) @(negedge vif.clk);
    bus_locked = 1'b1;
  endtask

  function void unlock();
    bus_locked = 1'b0;
  endfunction

  // One staged command at a time across processes
  bit command_claimed;

  task claim();
    sync();
    while (command_claimed) @(negedge vif.clk);
    command_claimed = 1'b1;
  endtask

  function void release_command();
    command_claimed = 1'b0;
  endfunction

  // One APB transfer, setup in the current cycle and access in the next. Transfers of
  // several processes interleave, which no register sequence here depends on.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit error);
    int waited = 0;
    lock();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    #1;
    while (vif.pready !== 1'b1) begin
      waited++;
      if (waited > 5000) begin
        dmp_report::error(vif.cycle, $sformatf("APB access to 0x%03h never completed", addr));
        break;
      end
      @(negedge vif.clk);
      #1;
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    last_access = vif.cycle;
    accesses++;
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    unlock();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit expect_error = 1'b0);
    bit [31:0] unused;
    bit error;
    access (1'b1, addr, data, strb, unused, error);
    if (error != expect_error)
      dmp_report::error(last_access, $sformatf(
                        "write of 0x%08h to 0x%03h: pslverr %0d", data, addr, error));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, data, error);
  endtask

  task wait_ready();
    bit [31:0] status;
    int polls = 0;
    do begin
      read(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 2000);
    if (!status[0]) dmp_report::error(vif.cycle, "STATUS.READY never rose");
  endtask

  // Start a command and poll until it is done
  task run_command(int opcode, bit clear_state = 1'b0);
    bit [31:0] status;
    longint started;
    int latency;
    write(REG_CMD, {23'h0, clear_state, 4'h0, 4'(opcode)});
    started = last_access;
    do begin
      read(REG_CMD_STATUS, status);
    end while (status[0] && last_access - started < 200);
    latency = int'(last_access - started);
    if (status[0]) dmp_report::error(last_access, $sformatf("command %0d still busy", opcode));
    commands++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
  endtask

  task read_results(bit [11:0] first, bit [11:0] last);
    bit [31:0] data;
    for (bit [11:0] offset = first; offset <= last; offset += 4) read(offset, data);
  endtask

  task stage_key(key_t key);
    write(REG_CMD_KEY_DA_LO, key[59:28]);
    write(REG_CMD_KEY_DA_HI, {16'h0, key[75:60]});
    write(REG_CMD_KEY_VID_APPID, {4'h0, key[27:16], key[15:0]});
  endtask

  task entry_write(location_t place, key_t key, bit valid, int sub);
    claim();
    write(REG_CMD_LOCATION, {
          9'h0, 3'(place.index), 3'h0, 1'(place.slot), 3'h0, 1'(place.way), 3'h0, 9'(place.bucket)
          });
    stage_key(key);
    write(REG_CMD_ENTRY, {valid, 21'h0, 10'(sub)});
    run_command(place.in_stash ? OP_STASH_WRITE : OP_ENTRY_WRITE);
    if (read_all_results) read_results(REG_RESULT_KEY_DA_LO, REG_RESULT_DEADLINE_HI);
    if (place.in_stash) shadow_stash[place.index] = '{valid, 1'b1, key, 10'(sub)};
    else shadow_way[place.way][place.bucket][place.slot] = '{valid, 1'b1, key, 10'(sub)};
    release_command();
  endtask

  task entry_read(location_t place);
    claim();
    write(REG_CMD_LOCATION, {
          9'h0, 3'(place.index), 3'h0, 1'(place.slot), 3'h0, 1'(place.way), 3'h0, 9'(place.bucket)
          });
    run_command(place.in_stash ? OP_STASH_READ : OP_ENTRY_READ);
    read_results(REG_RESULT_KEY_DA_LO,
                 read_all_results ? REG_RESULT_DEADLINE_HI : REG_RESULT_ENTRY);
    release_command();
  endtask

  task lookup(key_t key);
    claim();
    stage_key(key);
    run_command(OP_LOOKUP);
    read_results(REG_RESULT_KEY_DA_LO, read_all_results ? REG_RESULT_DEADLINE_HI : REG_RESULT_HASH);
    release_command();
  endtask

  task config_write(int sub, bit [31:0] conf_rev, bit sim_mode, bit sup_enable, bit clear_state);
    claim();
    write(REG_CMD_SUB_ID, 32'(sub));
    write(REG_CMD_CONFREV, conf_rev);
    write(REG_CMD_CONFIG_FLAGS, {30'h0, sup_enable, sim_mode});
    run_command(OP_CONFIG_WRITE, clear_state);
    if (read_all_results) read_results(REG_RESULT_KEY_DA_LO, REG_RESULT_DEADLINE_HI);
    release_command();
  endtask

  task config_read(int sub);
    claim();
    write(REG_CMD_SUB_ID, 32'(sub));
    run_command(OP_CONFIG_READ);
    read_results(read_all_results ? REG_RESULT_KEY_DA_LO : REG_RESULT_CONFREV,
                 read_all_results ? REG_RESULT_DEADLINE_HI : REG_RESULT_CONFIG_FLAGS);
    release_command();
  endtask

  // The scoreboard compares every result read with the model
  task state_read(int sub);
    claim();
    write(REG_CMD_SUB_ID, 32'(sub));
    run_command(OP_STATE_READ);
    read_results(read_all_results ? REG_RESULT_KEY_DA_LO : REG_RESULT_STNUM,
                 REG_RESULT_DEADLINE_HI);
    release_command();
  endtask

  task state_reset(int sub);
    claim();
    write(REG_CMD_SUB_ID, 32'(sub));
    run_command(OP_STATE_RESET);
    release_command();
  endtask

  // Cuckoo placement over both ways and the stash
  function location_t way_place(int way, int bucket, int slot);
    location_t place = '{default: 0};
    place.way = way;
    place.bucket = bucket;
    place.slot = slot;
    return place;
  endfunction

  function location_t stash_place(int index);
    location_t place = '{default: 0};
    place.in_stash = 1'b1;
    place.index = index;
    return place;
  endfunction

  function entry_t shadow_at(location_t place);
    if (place.in_stash) return shadow_stash[place.index];
    return shadow_way[place.way][place.bucket][place.slot];
  endfunction

  function bit find_key(key_t key, output location_t place);
    bit [8:0] index[2];
    index[0] = hash0(key);
    index[1] = hash1(key);
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < 2; s++) begin
        if (shadow_way[w][index[w]][s].valid && shadow_way[w][index[w]][s].key == key) begin
          place = way_place(w, index[w], s);
          return 1'b1;
        end
      end
    end
    foreach (shadow_stash[i]) begin
      if (shadow_stash[i].valid && shadow_stash[i].key == key) begin
        place = stash_place(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int place_code(location_t place);
    return place.in_stash ? 4096 + place.index : place.way * 2048 + place.bucket * 2 + place.slot;
  endfunction

  // Breadth-first search for a chain of moves that ends in a free way entry
  function bit find_path(key_t key, int max_depth, output location_t path[$]);
    location_t nodes[$];
    int parent[$];
    int depth[$];
    bit visited[int];
    location_t place;
    entry_t occupant;
    key_t owner;
    bit [8:0] index[2];
    path.delete();
    for (int head = -1; head < nodes.size(); head++) begin
      if (head >= 0) begin
        occupant = shadow_at(nodes[head]);
        if (!occupant.valid) begin
          for (int n = head; n >= 0; n = parent[n]) path.push_front(nodes[n]);
          return 1'b1;
        end
        if (depth[head] >= max_depth) continue;
        owner = occupant.key;
      end else owner = key;
      index[0] = hash0(owner);
      index[1] = hash1(owner);
      for (int w = 0; w < 2; w++) begin
        for (int s = 0; s < 2; s++) begin
          place = way_place(w, index[w], s);
          if (visited.exists(place_code(place))) continue;
          visited[place_code(place)] = 1'b1;
          nodes.push_back(place);
          parent.push_back(head);
          depth.push_back(head < 0 ? 0 : depth[head] + 1);
        end
      end
    end
    return 1'b0;
  endfunction

  // Insert or update a key; each move writes the new place before the old one is reused
  task insert(key_t key, int sub);
    location_t place;
    location_t path[$];
    entry_t mover;
    if (find_key(key, place)) begin
      entry_write(place, key, 1'b1, sub);
      return;
    end
    if (find_path(key, 4, path)) begin
      for (int i = path.size() - 1; i > 0; i--) begin
        mover = shadow_at(path[i-1]);
        entry_write(path[i], mover.key, 1'b1, mover.sub_id);
        moves++;
      end
      if (path.size() > max_path) max_path = path.size();
      entry_write(path[0], key, 1'b1, sub);
      return;
    end
    foreach (shadow_stash[i]) begin
      if (!shadow_stash[i].valid) begin
        entry_write(stash_place(i), key, 1'b1, sub);
        stash_placements++;
        return;
      end
    end
    dmp_report::error(vif.cycle, $sformatf("no place for key 0x%019h", key));
  endtask

  // Move a key to a chosen place, new place first
  task move(key_t key, location_t target);
    location_t place;
    entry_t entry;
    if (!find_key(key, place)) begin
      dmp_report::error(vif.cycle, $sformatf("move of absent key 0x%019h", key));
      return;
    end
    entry = shadow_at(place);
    entry_write(target, key, 1'b1, entry.sub_id);
    entry_write(place, key, 1'b0, entry.sub_id);
    moves++;
  endtask

  task remove(key_t key);
    location_t place;
    entry_t entry;
    if (!find_key(key, place)) return;
    entry = shadow_at(place);
    entry_write(place, key, 1'b0, entry.sub_id);
  endtask

  // Config first, then the entry that points at it
  task add_subscription(key_t key, int sub, bit [31:0] conf_rev, bit sim_mode = 1'b0,
                        bit sup_enable = 1'b1);
    config_write(sub, conf_rev, sim_mode, sup_enable, 1'b1);
    insert(key, sub);
  endtask
endclass
