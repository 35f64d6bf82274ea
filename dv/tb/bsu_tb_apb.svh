// APB4 master for the scene's accesses and the statistics reads

class bsu_tb_apb_driver;
  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  typedef enum int {
    READS_NONE,
    READS_PENDING,
    READS_RUNNING,
    READS_DONE
  } reads_state_e;

  // Scene list
  bsu_tb_apb_item           items             [        $];
  int                       item_index;
  bit                       drop_total_written[MAX_HEADS];

  // Reads of the statistics checker
  logic              [11:0] read_addr         [        $];
  logic              [31:0] read_data         [        $];
  reads_state_e             reads;

  // Head drivers, for accesses placed on a beat
  bsu_tb_head_driver        heads             [MAX_HEADS];

  // Bus state
  bus_state_e               state;
  bit                       internal;
  bsu_tb_apb_item           current;
  logic              [11:0] current_addr;
  int                       access_cycles;
  longint                   setup_cycle;
  longint                   last_end;
  int                       accesses;
  int                       delayed;

  // Port values for the next cycle
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic              [11:0] paddr;
  logic              [31:0] pwdata;
  logic              [ 3:0] pstrb;
  logic              [ 2:0] pprot;

  function new();
    stop();
    idle_bus();
  endfunction

  function void start(bsu_tb_apb_item items[$]);
    stop();
    this.items = items;
  endfunction

  // Abandons the scene list, the reads and any access in flight
  function void stop();
    items.delete();
    read_addr.delete();
    read_data.delete();
    item_index = 0;
    reads      = READS_NONE;
    state      = BUS_IDLE;
    last_end   = -1;
    foreach (drop_total_written[h]) drop_total_written[h] = 0;
  endfunction

  function bit scene_done();
    return item_index >= items.size();
  endfunction

  function void request_reads(logic [11:0] addrs[$]);
    read_addr = addrs;
    read_data.delete();
    reads = READS_PENDING;
  endfunction

  function bit reads_done();
    return reads == READS_DONE;
  endfunction

  function void release_reads();
    reads = READS_NONE;
  endfunction

  function void monitor(longint cycle, logic pready, logic pslverr, logic [31:0] prdata, logic irq);
    case (state)
      BUS_SETUP: begin
        state         = BUS_ACCESS;
        access_cycles = 0;
      end
      BUS_ACCESS: begin
        access_cycles++;
        if ($isunknown(pready)) report_error($sformatf("cycle %0d: pready_o unknown", cycle));
        if (pready === 1'b1) begin
          if (access_cycles == 1)
            report_error(
                $sformatf(
                "cycle %0d: access to %03h completed without its wait state", cycle, current_addr));
          complete(cycle, pslverr, prdata);
          state    = BUS_IDLE;
          last_end = cycle;
        end else if (access_cycles == 2) begin
          report_error(
              $sformatf(
              "cycle %0d: pready_o low in the second access cycle to %03h", cycle, current_addr));
        end
      end
      default: ;
    endcase

    // Interrupt waits
    if (!scene_done() && items[item_index].kind == ACCESS_IRQ &&
        cycle >= items[item_index].cycle && cycle > last_end && irq === 1'b1) begin
      if (trace) $display("[%0d] apb IRQ seen (%s)", cycle, items[item_index].origin);
      item_index++;
      last_end = cycle;
    end
  endfunction

  local function void complete(longint cycle, logic pslverr, logic [31:0] prdata);
    int head;
    if (internal) begin
      if (pslverr !== 1'b0 || $isunknown(prdata))
        report_error($sformatf(
                     "cycle %0d: statistics read of %03h gave pslverr %b data %h",
                     cycle,
                     current_addr,
                     pslverr,
                     prdata
                     ));
      read_data.push_back(prdata);
      if (read_data.size() == read_addr.size()) reads = READS_DONE;
      return;
    end

    if (trace)
      $display(
          "[%0d] apb %s %03h data %h err %b (%s)",
          cycle,
          current.kind == ACCESS_WRITE ? "W" : "R",
          current.addr,
          current.kind == ACCESS_WRITE ? current.data : prdata,
          pslverr,
          current.origin
      );
    if (pslverr !== current.err)
      report_error(
          $sformatf(
          "cycle %0d: %s: pslverr_o %b, expected %b", cycle, current.origin, pslverr, current.err));
    if (current.kind == ACCESS_READ && (prdata & current.mask) !== current.data)
      report_error($sformatf(
                   "cycle %0d: %s: read %03h gave %h, expected %h under mask %h",
                   cycle,
                   current.origin,
                   current.addr,
                   prdata,
                   current.data,
                   current.mask
                   ));

    if (current.anchored) check_anchor();

    // A cleared drop counter no longer matches the records seen
    head = int'(current.addr[11:8]) - 1;
    if (current.kind == ACCESS_WRITE && pslverr === 1'b0 && head >= 0 && head < MAX_HEADS &&
        current.addr[7:2] == REG_DROP_TOTAL[7:2])
      drop_total_written[head] = 1;
    item_index++;
  endfunction

  local function void check_anchor();
    longint beat_cycle;
    beat_cycle = heads[current.anchor_head].taken_at(current.anchor_beat);
    if (beat_cycle != setup_cycle + 1)
      report_error($sformatf(
                   "%s: access phase in cycle %0d, but head %0d took beat %0d in cycle %0d",
                   current.origin,
                   setup_cycle + 1,
                   current.anchor_head,
                   current.anchor_beat,
                   beat_cycle
                   ));
  endfunction

  local function void idle_bus();
    psel    = 0;
    penable = 0;
    pwrite  = 'x;
    paddr   = 'x;
    pwdata  = 'x;
    pstrb   = 'x;
    pprot   = 'x;
  endfunction

  local function bit scene_allows_reads(longint cycle);
    if (scene_done()) return 1;
    if (items[item_index].kind == ACCESS_IRQ) return 1;
    return items[item_index].cycle > cycle + longint'(POLL_GUARD_CYCLES);
  endfunction

  local function void start_access(logic write, logic [11:0] addr, logic [31:0] data,
                                   logic [3:0] strb, longint cycle);
    state        = BUS_SETUP;
    setup_cycle  = cycle;
    current_addr = addr;
    psel         = 1;
    penable      = 0;
    pwrite       = write;
    paddr        = addr;
    pwdata       = write ? data : 'x;
    pstrb        = write ? strb : 4'h0;
    pprot        = 3'(accesses);
    accesses++;
  endfunction

  function void drive(longint cycle);
    if (state == BUS_ACCESS) begin
      penable = 1;
      return;
    end
    idle_bus();
    if (reads == READS_RUNNING) begin
      internal = 1;
      start_access(0, read_addr[read_data.size()], '0, 4'h0, cycle);
    end else if (!scene_done() && items[item_index].kind != ACCESS_IRQ &&
                 cycle >= items[item_index].cycle && cycle > last_end) begin
      internal = 0;
      current  = items[item_index];
      if (cycle > current.cycle && cycle > last_end + 1) delayed++;
      if (current.anchored && cycle != current.cycle)
        report_error($sformatf(
                     "%s: access placed on a beat starts in cycle %0d instead of %0d",
                     current.origin,
                     cycle,
                     current.cycle
                     ));
      start_access(current.kind == ACCESS_WRITE, current.addr, current.data, current.strb, cycle);
    end else if (reads == READS_PENDING && scene_allows_reads(cycle)) begin
      internal = 1;
      reads    = READS_RUNNING;
      start_access(0, read_addr[0], '0, 4'h0, cycle);
    end
  endfunction

  function string progress();
    string waiting;
    if (scene_done()) return $sformatf("APB list done (%0d accesses)", items.size());
    waiting = "pending";
    if (items[item_index].kind == ACCESS_IRQ) waiting = "waiting for irq_o";
    return $sformatf(
        "APB list at access %0d of %0d (%s, %s)",
        item_index + 1,
        items.size(),
        items[item_index].origin,
        waiting
    );
  endfunction
endclass
