// ============================================================================
// tb_xbar.sv  Crossbar and sample memory unit testbench
// ============================================================================

module tb_xbar;
  timeunit 1ps; timeprecision 1ps;

  import mbp_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RANDOM_CYCLES = 12000;
  localparam int unsigned FE_INTERVAL = 6;

  typedef logic [SUBBLOCKS-1:0][SAMPLE_W-1:0] row_t;

  // Owner of each port, written out here from the port list
  localparam owner_e OWNER_OF[NUM_PORTS] = '{
      OWNER_ALU,
      OWNER_ALU,
      OWNER_ALU,
      OWNER_MAC,
      OWNER_MAC,
      OWNER_MAC,
      OWNER_DMA,
      OWNER_FE,
      OWNER_FE,
      OWNER_FE,
      OWNER_FE
  };

  // ==========================================================================
  // Clock, resets and the blocks under test
  // ==========================================================================
  logic        clk;
  logic        clkrst_rst_n;
  logic [63:0] clk_cycle;
  logic        rst_n;
  logic        core_rst;
  logic        core_rst_next;

  mbp_tb_clkrst u_clkrst (
      .clk_o  (clk),
      .rst_no (clkrst_rst_n),
      .cycle_o(clk_cycle)
  );

  mbp_watchdog #(
      .DEFAULT_MAX_CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk_i  (clk),
      .cycle_i(clk_cycle)
  );

  mbp_bank_if port_if[NUM_PORTS] ();
  mbp_bank_if bank_if[NUM_BANKS] ();
  mbp_regbus_if regbus ();
  mbp_own_if own ();

  mbp_xbar u_xbar (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_rst_i     (core_rst),
      .core_rst_next_i(core_rst_next),
      .regbus         (regbus),
      .own            (own),
      .ports          (port_if),
      .banks          (bank_if)
  );

  mbp_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .banks (bank_if)
  );

  // ==========================================================================
  // Port and register bus wiring
  // ==========================================================================
  logic               drv_req    [NUM_PORTS];
  logic               drv_open   [NUM_PORTS];
  logic               drv_write  [NUM_PORTS];
  logic         [2:0] drv_bank   [NUM_PORTS];
  stream_desc_t       drv_desc   [NUM_PORTS];
  logic         [2:0] drv_count  [NUM_PORTS];
  row_t               drv_wdata  [NUM_PORTS];
  logic               mon_rvalid [NUM_PORTS];
  logic         [2:0] mon_rcount [NUM_PORTS];
  row_t               mon_rdata  [NUM_PORTS];
  logic               mon_refused[NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port
    assign port_if[i].req   = drv_req[i];
    assign port_if[i].open  = drv_open[i];
    assign port_if[i].write = drv_write[i];
    assign port_if[i].bank  = drv_bank[i];
    assign port_if[i].desc  = drv_desc[i];
    assign port_if[i].count = drv_count[i];
    assign port_if[i].wdata = drv_wdata[i];
    assign mon_rvalid[i]    = port_if[i].rvalid;
    assign mon_rcount[i]    = port_if[i].rcount;
    assign mon_rdata[i]     = port_if[i].rdata;
    assign mon_refused[i]   = port_if[i].refused;
  end

  logic              rb_req;
  logic              rb_we;
  logic              rb_host;
  logic [REG_AW-1:0] rb_addr;
  logic [  XLEN-1:0] rb_wdata;

  assign regbus.req   = rb_req;
  assign regbus.we    = rb_we;
  assign regbus.host  = rb_host;
  assign regbus.addr  = rb_addr;
  assign regbus.wdata = rb_wdata;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // A generator of its own keeps one sequence per seed on both simulators
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'(rng_state[62:31] % range);
  endfunction

  function automatic logic [31:0] rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  typedef struct {
    int     offset;
    int     stride;
    amode_e mode;
    int     cbase;
    int     clen;
    int     span;
  } desc_t;

  typedef struct {
    bit valid;
    bit open;
    bit write;
    int bank;
    desc_t desc;
    int count;
    row_t wdata;
    bit fixed_data;
  } step_t;

  typedef struct {
    longint unsigned due;
    int              count;
    row_t            data;
    bit [3:0]        known;
    int              bank;
  } ret_t;

  owner_e                           m_owner            [NUM_BANKS];
  bit                               m_pend_valid;
  int                               m_pend_bank;
  owner_e                           m_pend_owner;
  logic            [          31:0] m_mem              [NUM_BANKS] [4096];
  desc_t                            m_agen_desc        [NUM_BANKS];
  int                               m_agen_index       [NUM_BANKS];
  logic            [          31:0] m_rd_count         [NUM_BANKS];
  logic            [          31:0] m_wr_count         [NUM_BANKS];
  step_t                            entering           [NUM_PORTS];
  ret_t                             exp_ret            [NUM_PORTS] [   $];
  bit                               exp_refused        [NUM_PORTS];
  bit              [NUM_OWNERS-1:0] exp_own_refused;
  logic            [          31:0] exp_rdata;
  longint unsigned                  cyc = 0;
  bit                               reset_seen = 1'b0;

  // Events that the directed tests must see happen
  int unsigned                      n_accepted = 0;
  int unsigned                      n_refused = 0;
  int unsigned                      n_drained = 0;
  int unsigned                      n_step_wraps = 0;
  int unsigned                      n_cmd_ok = 0;
  int unsigned                      n_cmd_rejected = 0;
  int unsigned                      n_collisions = 0;
  int unsigned                      n_clashes = 0;
  int unsigned                      n_count_size       [      1:4];
  int unsigned                      n_mode_steps       [        4];
  int unsigned                      n_port_steps       [NUM_PORTS];

  function automatic int modulo(input int value, input int base);
    int result;
    result = value % base;
    return (result < 0) ? result + base : result;
  endfunction

  function automatic int reverse_bits(input int value, input int width);
    int result = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index]) result |= 1 << (width - 1 - bit_index);
    end
    return result;
  endfunction

  // Offset of element n straight from the table of stream modes
  function automatic int element_offset(input desc_t desc, input int n);
    int low;
    case (desc.mode)
      AMODE_CIRC: return desc.cbase + modulo(desc.offset - desc.cbase + n * desc.stride, desc.clen);
      AMODE_BITREV: begin
        low = n % (1 << desc.span);
        return modulo(desc.offset + reverse_bits(low, desc.span) + (n - low), 4096);
      end
      AMODE_PAIRED:
      return modulo(desc.offset + 2 * (n / 4) + (1 << desc.span) * ((n / 2) % 2) + n % 2, 4096);
      default: return modulo(desc.offset + n * desc.stride, 4096);
    endcase
  endfunction

  // Whether the elements of a step fall into distinct sub-blocks, from the
  // offsets of the stream it opens or continues. A bit-reversed step carries
  // exactly 1 element.
  function automatic bit step_distinct(input desc_t desc, input int first_index, input int count);
    bit used[4];
    if (desc.mode == AMODE_BITREV && count > 1) return 1'b0;
    if (desc.mode == AMODE_PAIRED && count > 2) return 1'b0;
    for (int k = 0; k < 4; k++) used[k] = 1'b0;
    for (int k = 0; k < count; k++) begin
      int lane = element_offset(desc, first_index + k) % 4;
      if (used[lane]) return 1'b0;
      used[lane] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit is_core(input owner_e owner);
    return owner == OWNER_ALU || owner == OWNER_MAC;
  endfunction

  function automatic desc_t unpack_desc(input stream_desc_t packed_desc);
    desc_t desc;
    desc.offset = int'(packed_desc.offset);
    desc.stride = int'($signed(packed_desc.stride));
    desc.mode   = packed_desc.mode;
    desc.cbase  = int'(packed_desc.cbase);
    desc.clen   = int'(packed_desc.clen);
    desc.span   = int'(packed_desc.span);
    return desc;
  endfunction

  function automatic stream_desc_t pack_desc(input desc_t desc);
    stream_desc_t packed_desc;
    packed_desc.offset = OFFSET_W'(desc.offset);
    packed_desc.stride = STRIDE_W'(desc.stride);
    packed_desc.mode   = desc.mode;
    packed_desc.cbase  = OFFSET_W'(desc.cbase);
    packed_desc.clen   = CLEN_W'(desc.clen);
    packed_desc.span   = SPAN_W'(desc.span);
    return packed_desc;
  endfunction

  task automatic model_hard_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      m_owner[b]      = OWNER_NONE;
      m_rd_count[b]   = '0;
      m_wr_count[b]   = '0;
      m_agen_desc[b]  = '{offset: 0, stride: 0, mode: AMODE_LINEAR, cbase: 0, clen: 0, span: 0};
      m_agen_index[b] = 0;
    end
    m_pend_valid = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      entering[i].valid = 1'b0;
      exp_refused[i] = 1'b0;
      while (exp_ret[i].size() > 0 && exp_ret[i][$].due > cyc) void'(exp_ret[i].pop_back());
    end
    exp_own_refused = '0;
  endtask

  // ==========================================================================
  // Register page model
  // ==========================================================================
  function automatic logic [31:0] model_read(input logic [11:0] offset);
    logic [31:0] word = '0;
    if (offset == 12'h004) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        word[4*b+:3] = m_owner[b];
        word[4*b+3]  = m_pend_valid && m_pend_bank == b;
      end
    end else if (offset >= 12'h040 && offset < 12'h080 && offset[1:0] == 2'b00) begin
      word = offset[2] ? m_wr_count[offset[5:3]] : m_rd_count[offset[5:3]];
    end
    return word;
  endfunction

  function automatic bit model_known(input logic [11:0] offset);
    return offset == 12'h000 || offset == 12'h004
        || (offset >= 12'h040 && offset < 12'h080 && offset[1:0] == 2'b00);
  endfunction

  // Outcome of an ownership command from the rules of the Ownership section
  function automatic bit command_ok(input logic [31:0] word, output int bank,
                                    output owner_e result);
    int     op = int'(word[1:0]);
    owner_e named = owner_e'(word[10:8]);
    owner_e new_owner = owner_e'(word[14:12]);
    owner_e current;
    bit     new_real;
    bank     = int'(word[6:4]);
    current  = m_owner[bank];
    new_real = word[14:12] >= 3'd1 && word[14:12] <= 3'd4;
    result   = (op == 1) ? OWNER_NONE : new_owner;
    if (m_pend_valid && m_pend_bank == bank) return 1'b0;
    case (op)
      0: return current == OWNER_NONE && new_real;
      1: return named != OWNER_NONE && named == current;
      2: return named != OWNER_NONE && named == current && new_real && new_owner != current;
      default: return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Stream drivers
  // ==========================================================================
  typedef struct {
    bit    active;
    bit    first;
    bit    write;
    int    bank;
    desc_t desc;
    int    remaining;
    int    size;
    int    interval;
    int    wait_cycles;
  } stream_t;

  stream_t streams                   [ NUM_PORTS];
  int      bank_lock                 [ NUM_BANKS];
  longint  bank_stepped              [ NUM_BANKS];
  longint  last_present              [NUM_OWNERS]       [NUM_BANKS];
  bit      random_on = 1'b0;
  bit      core_rst_hold = 1'b0;
  bit      port_on                   [ NUM_PORTS];
  bit      hold_reset_traffic = 1'b0;

  // Directed steps and commands, keyed by the cycle they are presented in
  step_t   planned_steps             [longint unsigned] [NUM_PORTS];
  bit      planned_any               [longint unsigned];

  typedef struct {
    bit          host;
    bit          write;
    logic [11:0] offset;
    logic [31:0] data;
  } access_t;

  access_t ctl_queue     [$];
  access_t host_queue    [$];
  access_t planned_access[longint unsigned];

  function automatic int step_limit(input desc_t desc);
    if (desc.mode == AMODE_BITREV) return 1;
    if (desc.mode == AMODE_PAIRED) return 2;
    if (desc.stride % 2 != 0) return 4;
    if (modulo(desc.stride, 4) == 2) return 2;
    return 1;
  endfunction

  function automatic desc_t random_desc(input bit single);
    desc_t desc;
    int    pick = rnd(11);
    desc.span  = 0;
    desc.cbase = 0;
    desc.clen  = 0;
    if (pick < 5) begin
      desc.mode   = AMODE_LINEAR;
      desc.offset = rnd(4096);
      case (rnd(
          4
      ))
        0: desc.stride = 1;
        1: desc.stride = int'(rnd(17)) - 8;
        2: desc.stride = int'(rnd(4096)) - 2048;
        default: desc.stride = 2 * int'(rnd(9)) - 8 + 1;
      endcase
    end else if (pick < 8 || single) begin
      desc.mode   = AMODE_CIRC;
      desc.clen   = 4 * (1 + int'(rnd(chance(70) ? 16 : 1024)));
      desc.cbase  = 4 * int'(rnd((4096 - desc.clen) / 4 + 1));
      desc.offset = desc.cbase + int'(rnd(desc.clen));
      desc.stride = int'(rnd(desc.clen / 2 + 1)) - desc.clen / 4;
      if (chance(50) && desc.clen >= 4) desc.stride = chance(50) ? 1 : -1;
    end else if (pick < 10) begin
      desc.mode   = AMODE_BITREV;
      desc.offset = rnd(4096);
      desc.stride = int'(rnd(4096)) - 2048;
      desc.span   = rnd(13);
    end else begin
      desc.mode   = AMODE_PAIRED;
      desc.offset = chance(20) ? 4096 - int'(rnd(8)) : rnd(4096);
      desc.stride = int'(rnd(4096)) - 2048;
      desc.span   = 2 + rnd(10);
    end
    return desc;
  endfunction

  function automatic bit port_writes(input int port);
    case (port)
      int'(PORT_ALU_S), int'(PORT_MAC_S), int'(PORT_FE0), int'(PORT_FE1), int'(PORT_FE2), int'(PORT_FE3):
      return 1'b1;
      int'(PORT_DMA): return chance(50);
      default: return 1'b0;
    endcase
  endfunction

  task automatic release_stream(input int port);
    if (streams[port].active && bank_lock[streams[port].bank] == port) begin
      bank_lock[streams[port].bank] = -1;
    end
    streams[port].active = 1'b0;
  endtask

  task automatic start_stream(input int port, input int bank, input bit write, input desc_t desc,
                              input int length, input int size, input int interval);
    streams[port] = '{
        active: 1'b1,
        first: 1'b1,
        write: write,
        bank: bank,
        desc: desc,
        remaining: length,
        size: size,
        interval: interval,
        wait_cycles: 0
    };
    bank_lock[bank] = port;
  endtask

  task automatic random_stream(input int port, input longint unsigned next);
    int    owned[$];
    int    free_banks[$];
    int    bank;
    desc_t desc;
    bit    single;
    int    size;
    int    interval;
    owner_e future;

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_lock[b] >= 0 || bank_stepped[b] == longint'(next)) continue;
      free_banks.push_back(b);
      future = (m_pend_valid && m_pend_bank == b) ? m_pend_owner : m_owner[b];
      if (future == OWNER_OF[port]) owned.push_back(b);
    end
    if (free_banks.size() == 0) return;
    if (owned.size() > 0 && chance(92)) bank = owned[rnd(owned.size())];
    else if (owned.size() > 0 || chance(10)) bank = free_banks[rnd(free_banks.size())];
    else return;

    single = port >= int'(PORT_FE0);
    desc   = random_desc(single);
    if (single) begin
      size = 1;
      interval = FE_INTERVAL;
      if (desc.mode == AMODE_CIRC) desc.stride = 1;
    end else begin
      size = 1 + rnd(step_limit(desc));
      interval = 1;
      if (size == 1 && chance(30)) interval = 1 << rnd(5);
    end
    start_stream(port, bank, port_writes(port), desc, 1 + rnd(chance(90) ? 40 : 400), size,
                 interval);

    // Now and then a stream without a descriptor continues whatever its bank
    // holds, with steps that may share a sub-block
    if (!single && chance(5)) begin
      streams[port].first = 1'b0;
      streams[port].size  = 1 + rnd(4);
    end
  endtask

  // ==========================================================================
  // Model evaluation of one cycle
  // ==========================================================================
  task automatic check_outputs();
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (mon_refused[i] !== exp_refused[i]) begin
        mbp_tb_pkg::note_error(
            $sformatf(
            "cycle %0d port %0d refused %b, model %b", cyc, i, mon_refused[i], exp_refused[i]));
      end
      if (mon_rvalid[i] === 1'b1) begin
        if (exp_ret[i].size() == 0 || exp_ret[i][0].due != cyc) begin
          mbp_tb_pkg::note_error($sformatf("cycle %0d port %0d unexpected read data", cyc, i));
        end else begin
          ret_t ret = exp_ret[i].pop_front();
          if (mon_rcount[i] !== 3'(ret.count)) begin
            mbp_tb_pkg::note_error(
                $sformatf(
                "cycle %0d port %0d rcount %0d, model %0d", cyc, i, mon_rcount[i], ret.count));
          end
          for (int k = 0; k < SUBBLOCKS; k++) begin
            if (ret.known[k] && mon_rdata[i][k] !== ret.data[k]) begin
              mbp_tb_pkg::note_error($sformatf(
                                     "cycle %0d port %0d bank %0d element %0d data %h, model %h",
                                     cyc,
                                     i,
                                     ret.bank,
                                     k,
                                     mon_rdata[i][k],
                                     ret.data[k]
                                     ));
            end
          end
          if (m_owner[ret.bank] != OWNER_OF[i]) n_drained++;
        end
      end else if (mon_rvalid[i] !== 1'b0) begin
        mbp_tb_pkg::note_error($sformatf("cycle %0d port %0d rvalid unknown", cyc, i));
      end
      while (exp_ret[i].size() > 0 && exp_ret[i][0].due <= cyc) begin
        mbp_tb_pkg::note_error(
            $sformatf("cycle %0d port %0d read due in cycle %0d missing", cyc, i, exp_ret[i][0].due
            ));
        void'(exp_ret[i].pop_front());
      end
    end
    if (own.refused !== exp_own_refused) begin
      mbp_tb_pkg::note_error(
          $sformatf("cycle %0d owner refusal pulses %b, model %b", cyc, own.refused, exp_own_refused
          ));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (own.owner[b] !== m_owner[b]) begin
        mbp_tb_pkg::note_error(
            $sformatf("cycle %0d bank %0d owner %0d, model %0d", cyc, b, own.owner[b], m_owner[b]));
      end
      if (own.pending[b] !== (m_pend_valid && m_pend_bank == b)) begin
        mbp_tb_pkg::note_error($sformatf("cycle %0d bank %0d pending %b", cyc, b, own.pending[b]));
      end
    end
    if (regbus.rdata !== exp_rdata) begin
      mbp_tb_pkg::note_error(
          $sformatf("cycle %0d register rdata %h, model %h", cyc, regbus.rdata, exp_rdata));
    end
  endtask

  // The lowest live port whose owner holds the bank takes it
  task automatic enter_steps();
    bit entered[NUM_BANKS];
    bit taken  [NUM_BANKS];
    for (int b = 0; b < NUM_BANKS; b++) begin
      entered[b] = 1'b0;
      taken[b]   = 1'b0;
    end
    exp_own_refused = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      step_t step = entering[i];
      bit    live;
      bit    owned;
      bit    distinct;
      exp_refused[i] = 1'b0;
      live = step.valid && rst_n && !(core_rst && is_core(OWNER_OF[i]));
      if (!live) continue;
      if (entered[step.bank]) n_collisions++;
      entered[step.bank] = 1'b1;
      owned = !taken[step.bank] && m_owner[step.bank] == OWNER_OF[i];
      distinct = step.open ? step_distinct(step.desc, 0, step.count) :
          step_distinct(m_agen_desc[step.bank], m_agen_index[step.bank], step.count);
      if (owned) taken[step.bank] = 1'b1;
      if (owned && distinct) begin
        accept_step(i, step);
        continue;
      end
      if (owned) n_clashes++;
      exp_refused[i] = 1'b1;
      exp_own_refused[OWNER_OF[i]] = 1'b1;
      n_refused++;
    end
  endtask

  task automatic accept_step(input int port, input step_t step);
    ret_t ret;
    int   offset;
    int   first_index;
    int   previous;
    if (step.open) begin
      m_agen_desc[step.bank]  = step.desc;
      m_agen_index[step.bank] = 0;
    end
    first_index = m_agen_index[step.bank];
    ret = '{due: cyc + 2, count: step.count, data: '0, known: '0, bank: step.bank};
    previous = -1;
    for (int k = 0; k < step.count; k++) begin
      offset = element_offset(m_agen_desc[step.bank], first_index + k);
      if (k > 0 && m_agen_desc[step.bank].mode == AMODE_CIRC && offset < previous
          && m_agen_desc[step.bank].stride > 0) begin
        n_step_wraps++;
      end
      previous = offset;
      if (step.write) begin
        m_mem[step.bank][offset] = step.wdata[k];
      end else begin
        ret.data[k]  = m_mem[step.bank][offset];
        ret.known[k] = !$isunknown(m_mem[step.bank][offset]);
      end
    end
    for (int k = step.count; k < SUBBLOCKS; k++) ret.known[k] = 1'b1;
    m_agen_index[step.bank] = first_index + step.count;
    if (step.write) m_wr_count[step.bank] += step.count;
    else begin
      m_rd_count[step.bank] += step.count;
      exp_ret[port].push_back(ret);
    end
    n_accepted++;
    n_count_size[step.count]++;
    n_mode_steps[m_agen_desc[step.bank].mode]++;
    n_port_steps[port]++;
  endtask

  task automatic model_cycle();
    int            bank;
    owner_e        result;
    bit            ok;
    bit            cmd_accepted = 1'b0;
    int            cmd_bank = 0;
    owner_e        cmd_result = OWNER_NONE;
    logic   [11:0] offset = rb_addr[11:0];
    logic   [31:0] read_value = '0;

    // Outputs are unknown until the first reset edge
    if (reset_seen) check_outputs();

    // Register access of this cycle, read before the counters move
    if (rb_req) begin
      bit expect_err = !model_known(offset);
      if (!rb_we) read_value = model_read(offset);
      if (rb_we && offset == 12'h000) begin
        ok = command_ok(rb_wdata, bank, result);
        expect_err = !ok;
        if (ok) begin
          cmd_accepted = 1'b1;
          cmd_bank = bank;
          cmd_result = result;
          n_cmd_ok++;
        end else begin
          n_cmd_rejected++;
        end
      end
      if (regbus.err !== expect_err) begin
        mbp_tb_pkg::note_error($sformatf(
                               "cycle %0d register %h we %b data %h err %b, model %b",
                               cyc,
                               offset,
                               rb_we,
                               rb_wdata,
                               regbus.err,
                               expect_err
                               ));
      end
    end else if (regbus.err !== 1'b0) begin
      mbp_tb_pkg::note_error($sformatf("cycle %0d err without a request", cyc));
    end

    enter_steps();

    if (rb_req && rb_we && model_known(offset) && offset >= 12'h040) begin
      if (offset[2]) m_wr_count[offset[5:3]] = rb_wdata;
      else m_rd_count[offset[5:3]] = rb_wdata;
    end

    // Ownership in effect next cycle
    if (m_pend_valid) m_owner[m_pend_bank] = m_pend_owner;
    if (core_rst) begin
      for (int b = 0; b < NUM_BANKS; b++) if (is_core(m_owner[b])) m_owner[b] = OWNER_NONE;
    end
    m_pend_valid = cmd_accepted;
    m_pend_bank  = cmd_bank;
    m_pend_owner = cmd_result;
    exp_rdata    = (rb_req && !rb_we) ? read_value : '0;

    for (int i = 0; i < NUM_PORTS; i++) begin
      entering[i].valid = drv_req[i] === 1'b1;
      entering[i].open  = drv_open[i];
      entering[i].write = drv_write[i];
      entering[i].bank  = drv_bank[i];
      entering[i].desc  = unpack_desc(drv_desc[i]);
      entering[i].count = drv_count[i];
      entering[i].wdata = drv_wdata[i];
    end

    if (!rst_n) begin
      model_hard_reset();
      exp_rdata  = '0;
      reset_seen = 1'b1;
    end
  endtask

  // ==========================================================================
  // Stimulus of the next cycle
  // ==========================================================================
  task automatic present_steps(input longint unsigned next);
    for (int i = 0; i < NUM_PORTS; i++) begin
      step_t step = '{
          valid: 1'b0,
          open: 1'b0,
          write: 1'b0,
          bank: 0,
          desc: m_agen_desc[0],
          count: 1,
          wdata: '0,
          fixed_data: 1'b0
      };
      if (planned_any.exists(next) && planned_steps[next][i].valid) begin
        step = planned_steps[next][i];
      end else if (hold_reset_traffic) begin
        step.valid = chance(50);
        step.open  = 1'b1;
        step.write = chance(50);
        step.bank  = rnd(NUM_BANKS);
        step.desc  = random_desc(1'b0);
        step.count = 1;
      end else if (port_on[i] && !(core_rst_hold && is_core(OWNER_OF[i]))) begin
        if (!streams[i].active && random_on && chance(20)) random_stream(i, next);
        if (streams[i].active && streams[i].wait_cycles > 0) begin
          streams[i].wait_cycles--;
        end else if (streams[i].active) begin
          step.valid = 1'b1;
          step.open = streams[i].first;
          step.write = streams[i].write;
          step.bank = streams[i].bank;
          step.desc = streams[i].desc;
          step.count = (streams[i].remaining < streams[i].size) ? streams[i].remaining
                                                                : streams[i].size;
          streams[i].first = 1'b0;
          streams[i].remaining -= step.count;
          streams[i].wait_cycles = streams[i].interval - 1;
          if (streams[i].remaining == 0) release_stream(i);
        end
      end
      if (step.valid && !step.fixed_data) begin
        for (int k = 0; k < SUBBLOCKS; k++) step.wdata[k] = (k < step.count) ? rnd32() : 32'h0;
      end
      if (step.valid) begin
        last_present[OWNER_OF[i]][step.bank] = longint'(next);
        bank_stepped[step.bank] = longint'(next);
      end
      drv_req[i]   <= step.valid;
      drv_open[i]  <= step.open;
      drv_write[i] <= step.write;
      drv_bank[i]  <= 3'(step.bank);
      drv_desc[i]  <= pack_desc(step.desc);
      drv_count[i] <= 3'(step.count);
      drv_wdata[i] <= step.wdata;
    end
  endtask

  // A command that hands a bank to an owner whose port has just presented a
  // step there would let that port continue a stream it believes refused,
  // which no correct program does.
  function automatic bit command_safe(input logic [31:0] word, input longint unsigned next);
    owner_e new_owner = owner_e'(word[14:12]);
    int     bank = int'(word[6:4]);
    if (word[1:0] == 2'd1 || new_owner > OWNER_FE) return 1'b1;
    return longint'(next) - last_present[new_owner][bank] > 3;
  endfunction

  function automatic access_t random_access(input bit host);
    access_t access;
    int      bank = rnd(NUM_BANKS);
    owner_e  current = m_owner[bank];
    owner_e  new_owner = owner_e'(1 + rnd(4));
    access.host   = host;
    access.write  = 1'b1;
    access.offset = 12'h000;
    case (rnd(
        12
    ))
      0, 1, 2, 3:
      access.data = {17'd0, 3'(new_owner), 1'b0, 3'(current), 1'b0, 3'(bank), 2'd0, 2'd2};
      4, 5: access.data = {17'd0, 3'd0, 1'b0, 3'(current), 1'b0, 3'(bank), 2'd0, 2'd1};
      6, 7: access.data = {17'd0, 3'(new_owner), 1'b0, 3'd0, 1'b0, 3'(bank), 2'd0, 2'd0};
      8: access.data = rnd32() & 32'h0000_7773;
      9: begin
        access.write  = 1'b0;
        access.offset = 12'h004;
      end
      10: begin
        access.write  = chance(20);
        access.offset = 12'h040 + 12'(8 * rnd(NUM_BANKS)) + (chance(50) ? 12'h004 : 12'h000);
        access.data   = chance(50) ? 32'h0 : rnd32();
      end
      default: begin
        access.write  = chance(50);
        access.offset = chance(50) ? 12'(rnd(4096)) : 12'(4 * rnd(40));
        access.data   = rnd32();
      end
    endcase
    return access;
  endfunction

  task automatic present_access(input longint unsigned next);
    access_t access;
    bit      have = 1'b0;
    if (planned_access.exists(next)) begin
      access = planned_access[next];
      have   = 1'b1;
    end else if (random_on && !hold_reset_traffic) begin
      if (chance(6)) ctl_queue.push_back(random_access(1'b0));
      if (chance(4)) host_queue.push_back(random_access(1'b1));
    end
    // The controller goes first, as the register decoder orders them
    if (!have && ctl_queue.size() > 0) begin
      access = ctl_queue.pop_front();
      have   = 1'b1;
    end else if (!have && host_queue.size() > 0) begin
      access = host_queue.pop_front();
      have   = 1'b1;
    end
    if (have && !planned_access.exists(
            next
        ) && access.write && access.offset == 12'h000 && !command_safe(
            access.data, next
        )) begin
      have = 1'b0;
    end
    rb_req   <= have;
    rb_we    <= have && access.write;
    rb_host  <= have && access.host;
    rb_addr  <= {4'(PAGE_XBAR), have ? access.offset : 12'h000};
    rb_wdata <= have ? access.data : 32'h0;
  endtask

  // ==========================================================================
  // Cycle process
  // ==========================================================================
  bit plan_rst_n[longint unsigned];
  bit plan_core [longint unsigned];

  always @(posedge clk) begin
    model_cycle();

    // Driver reactions to what the ports saw this cycle
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (mon_refused[i] === 1'b1) release_stream(i);
    end
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) release_stream(i);
    end

    if (plan_rst_n.exists(cyc + 1)) begin
      rst_n <= plan_rst_n[cyc+1];
      if (!plan_rst_n[cyc+1]) begin
        for (int i = 0; i < NUM_PORTS; i++) release_stream(i);
      end
    end
    if (plan_core.exists(cyc + 1)) core_rst_hold = plan_core[cyc+1];
    if (core_rst_hold) begin
      for (int i = 0; i < NUM_PORTS; i++) if (is_core(OWNER_OF[i])) release_stream(i);
    end
    core_rst <= core_rst_hold;
    core_rst_next <= plan_core.exists(cyc + 2) ? plan_core[cyc+2] : core_rst_hold;

    present_steps(cyc + 1);
    present_access(cyc + 1);
    if (planned_any.exists(cyc)) begin
      planned_any.delete(cyc);
      planned_steps.delete(cyc);
    end
    if (planned_access.exists(cyc)) planned_access.delete(cyc);
    cyc++;
  end

  // ==========================================================================
  // Directed helpers
  // ==========================================================================
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycle(input longint unsigned target);
    while (cyc < target) next_cycle();
  endtask

  function automatic step_t make_step(input int bank, input bit write, input bit open,
                                      input desc_t desc, input int count);
    step_t step;
    step.valid = 1'b1;
    step.open = open;
    step.write = write;
    step.bank = bank;
    step.desc = desc;
    step.count = count;
    step.wdata = '0;
    step.fixed_data = 1'b0;
    return step;
  endfunction

  task automatic plan_step(input longint unsigned at, input port_e port, input step_t step);
    step_t empty_row[NUM_PORTS];
    if (!planned_any.exists(at)) begin
      for (int i = 0; i < NUM_PORTS; i++) empty_row[i].valid = 1'b0;
      planned_steps[at] = empty_row;
      planned_any[at]   = 1'b1;
    end
    planned_steps[at][port] = step;
  endtask

  function automatic logic [31:0] command(input own_op_e op, input int bank, input owner_e named,
                                          input owner_e new_owner);
    return {17'd0, 3'(new_owner), 1'b0, 3'(named), 1'b0, 3'(bank), 2'd0, 2'(op)};
  endfunction

  task automatic plan_command(input longint unsigned at, input bit host, input logic [31:0] word);
    planned_access[at] = '{host: host, write: 1'b1, offset: 12'h000, data: word};
  endtask

  task automatic plan_read(input longint unsigned at, input logic [11:0] offset);
    planned_access[at] = '{host: 1'b1, write: 1'b0, offset: offset, data: 32'h0};
  endtask

  task automatic plan_write(input longint unsigned at, input logic [11:0] offset,
                            input logic [31:0] data);
    planned_access[at] = '{host: 1'b0, write: 1'b1, offset: offset, data: data};
  endtask

  task automatic quiesce(input int unsigned cycles);
    random_on = 1'b0;
    while (1) begin
      bit busy = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) busy |= streams[i].active;
      if (!busy && ctl_queue.size() == 0 && host_queue.size() == 0) break;
      next_cycle();
    end
    repeat (cycles) next_cycle();
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) mbp_tb_pkg::note_error($sformatf("cycle %0d: %s", cyc, what));
  endtask

  // Give a bank to an owner through commands and wait until it holds
  task automatic set_owner(input int bank, input owner_e owner);
    longint unsigned at;
    if (m_owner[bank] == owner) return;
    at = cyc + 2;
    if (m_owner[bank] == OWNER_NONE)
      plan_command(at, 1'b0, command(OWN_CLAIM, bank, OWNER_NONE, owner));
    else if (owner == OWNER_NONE)
      plan_command(at, 1'b0, command(OWN_RELEASE, bank, m_owner[bank], OWNER_NONE));
    else plan_command(at, 1'b0, command(OWN_TRANSFER, bank, m_owner[bank], owner));
    wait_cycle(at + 3);
    expect_true(m_owner[bank] == owner, $sformatf("bank %0d did not go to owner %0d", bank, owner));
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  desc_t linear_one = '{offset: 0, stride: 1, mode: AMODE_LINEAR, cbase: 0, clen: 0, span: 0};

  task automatic test_preload();
    for (int b = 0; b < NUM_BANKS; b++) set_owner(b, OWNER_DMA);
    for (int b = 0; b < NUM_BANKS; b++) begin
      start_stream(int'(PORT_DMA), b, 1'b1, linear_one, 4096, 4, 1);
      while (streams[PORT_DMA].active) next_cycle();
    end
    quiesce(4);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int o = 0; o < 4096; o++) begin
        expect_true(!$isunknown(m_mem[b][o]), "preload left a sample unwritten");
      end
    end
  endtask

  // Transfer a bank while its reads still return, the new owner's first
  // step entering exactly two cycles after the command
  task automatic test_drain();
    longint unsigned m;
    desc_t desc = '{offset: 100, stride: 1, mode: AMODE_LINEAR, cbase: 0, clen: 0, span: 0};
    int unsigned drained_before = n_drained;
    quiesce(2);
    set_owner(2, OWNER_ALU);
    m = cyc + 6;
    for (int n = 0; n < 4; n++) begin
      plan_step(m - 3 + longint'(n), PORT_ALU_A, make_step(2, 1'b0, n == 0, desc, 4));
    end
    plan_command(m, 1'b0, command(OWN_TRANSFER, 2, OWNER_ALU, OWNER_MAC));
    plan_step(m + 1, PORT_MAC_A, make_step(2, 1'b0, 1'b1, desc, 4));
    wait_cycle(m + 2);
    expect_true(own.owner[2] == OWNER_MAC, "new owner not in effect at m+2");
    wait_cycle(m + 3);
    expect_true(mon_rvalid[PORT_ALU_A] === 1'b1, "old owner's read did not drain at m+3");
    expect_true(mon_refused[PORT_MAC_A] === 1'b0, "new owner's step at m+2 refused");
    wait_cycle(m + 4);
    expect_true(mon_rvalid[PORT_MAC_A] === 1'b1, "new owner's first read missing at m+4");
    wait_cycle(m + 8);
    expect_true(n_drained > drained_before, "no read returned after the hand-over");
  endtask

  // Circular buffer of 16 samples at 64, wrapping between elements 1 and 2
  task automatic test_circular_wrap();
    desc_t desc = '{offset: 76, stride: 3, mode: AMODE_CIRC, cbase: 64, clen: 16, span: 0};
    longint unsigned at;
    int unsigned wraps_before = n_step_wraps;
    quiesce(2);
    set_owner(5, OWNER_MAC);
    at = cyc + 2;
    plan_step(at, PORT_MAC_S, make_step(5, 1'b1, 1'b1, desc, 4));
    plan_step(at + 1, PORT_MAC_S, make_step(5, 1'b1, 1'b0, desc, 4));
    plan_step(at + 2, PORT_MAC_S, make_step(5, 1'b1, 1'b0, desc, 3));
    plan_step(at + 4, PORT_MAC_A, make_step(5, 1'b0, 1'b1, desc, 4));
    plan_step(at + 5, PORT_MAC_A, make_step(5, 1'b0, 1'b0, desc, 4));
    plan_step(at + 6, PORT_MAC_A, make_step(5, 1'b0, 1'b0, desc, 3));
    wait_cycle(at + 12);
    expect_true(n_step_wraps > wraps_before, "no wrap inside a step");
    expect_true(element_offset(desc, 2) == 66, "model wrap of element 2");
  endtask

  // Two ports on one bank in one cycle: the lowest port whose owner holds
  // the bank in the entry cycle is served
  task automatic test_collision();
    longint unsigned at;
    longint unsigned m;
    int unsigned     collisions_before = n_collisions;

    // Two ports of the owner
    quiesce(2);
    set_owner(1, OWNER_ALU);
    at = cyc + 2;
    plan_step(at, PORT_ALU_B, make_step(1, 1'b0, 1'b1, linear_one, 4));
    plan_step(at, PORT_ALU_A, make_step(1, 1'b0, 1'b1, linear_one, 2));
    wait_cycle(at + 2);
    expect_true(mon_refused[PORT_ALU_B] === 1'b1 && mon_refused[PORT_ALU_A] === 1'b0,
                "collision not served to the lower port");
    expect_true(own.refused[OWNER_ALU] === 1'b1, "no ALU refusal pulse");
    wait_cycle(at + 3);
    expect_true(mon_rvalid[PORT_ALU_A] === 1'b1 && mon_rcount[PORT_ALU_A] == 3'd2,
                "lower port not served");

    // A lower port of another owner
    set_owner(3, OWNER_MAC);
    at = cyc + 2;
    plan_step(at, PORT_ALU_A, make_step(3, 1'b0, 1'b1, linear_one, 1));
    plan_step(at, PORT_MAC_B, make_step(3, 1'b0, 1'b1, linear_one, 1));
    wait_cycle(at + 2);
    expect_true(mon_refused[PORT_ALU_A] === 1'b1 && mon_refused[PORT_MAC_B] === 1'b0,
                "owner's port refused beside a lower port");
    wait_cycle(at + 3);
    expect_true(mon_rvalid[PORT_MAC_B] === 1'b1, "owner's port not served");

    // DMA writes into its bank up to m+3 while FE takes it over at m+2
    quiesce(2);
    set_owner(5, OWNER_DMA);
    m = cyc + 6;
    for (int n = 0; n < 5; n++) begin
      plan_step(m - 2 + longint'(n), PORT_DMA, make_step(5, 1'b1, n == 0, linear_one, 1));
    end
    plan_command(m, 1'b0, command(OWN_TRANSFER, 5, OWNER_DMA, OWNER_FE));
    plan_step(m + 1, PORT_FE1, make_step(5, 1'b1, 1'b1, linear_one, 1));
    plan_step(m + 2, PORT_FE2, make_step(5, 1'b1, 1'b1, linear_one, 1));
    wait_cycle(m + 3);
    expect_true(mon_refused[PORT_FE1] === 1'b0 && mon_refused[PORT_DMA] === 1'b1,
                "FE write at m+2 not served beside the old owner");
    wait_cycle(m + 4);
    expect_true(mon_refused[PORT_FE2] === 1'b0 && mon_refused[PORT_DMA] === 1'b1,
                "FE write at m+3 not served beside the old owner");

    // ALU reads its bank up to m+3 while MAC takes it over at m+2
    quiesce(2);
    set_owner(2, OWNER_ALU);
    m = cyc + 6;
    for (int n = 0; n < 5; n++) begin
      plan_step(m - 2 + longint'(n), PORT_ALU_A, make_step(2, 1'b0, n == 0, linear_one, 1));
    end
    plan_command(m, 1'b0, command(OWN_TRANSFER, 2, OWNER_ALU, OWNER_MAC));
    plan_step(m + 1, PORT_MAC_A, make_step(2, 1'b0, 1'b1, linear_one, 1));
    wait_cycle(m + 3);
    expect_true(mon_refused[PORT_MAC_A] === 1'b0 && mon_refused[PORT_ALU_A] === 1'b1,
                "MAC read at m+2 not served beside the old owner");
    expect_true(own.refused == 5'b00010, "ALU pulse only");
    wait_cycle(m + 4);
    expect_true(mon_rvalid[PORT_MAC_A] === 1'b1, "MAC read at m+2 not returned");
    expect_true(n_collisions >= collisions_before + 4, "collisions not modelled");
  endtask

  // Steps on banks of other owners, one per owner
  task automatic test_refusals();
    longint unsigned at;
    quiesce(2);
    set_owner(0, OWNER_DMA);
    set_owner(3, OWNER_FE);
    at = cyc + 2;
    plan_step(at, PORT_ALU_S, make_step(0, 1'b1, 1'b1, linear_one, 4));
    plan_step(at, PORT_MAC_B, make_step(3, 1'b0, 1'b1, linear_one, 4));
    plan_step(at + 1, PORT_DMA, make_step(3, 1'b1, 1'b1, linear_one, 4));
    plan_step(at + 1, PORT_FE1, make_step(0, 1'b1, 1'b1, linear_one, 1));
    wait_cycle(at + 2);
    expect_true(own.refused == 5'b00110, "ALU and MAC pulses");
    wait_cycle(at + 3);
    expect_true(own.refused == 5'b11000, "DMA and FE pulses");
    wait_cycle(at + 4);
    expect_true(own.refused == 5'b00000, "pulses last one cycle");
  endtask

  // Rejections, same-cycle pairs and the counters
  task automatic test_commands();
    longint unsigned at;
    quiesce(2);
    set_owner(4, OWNER_NONE);
    set_owner(6, OWNER_DMA);
    at = cyc + 2;
    plan_command(at, 1'b0, command(OWN_CLAIM, 4, OWNER_NONE, OWNER_NONE));
    plan_command(at + 1, 1'b1, command(OWN_CLAIM, 6, OWNER_NONE, OWNER_ALU));
    plan_command(at + 2, 1'b0, command(OWN_RELEASE, 6, OWNER_MAC, OWNER_NONE));
    plan_command(at + 3, 1'b1, command(OWN_TRANSFER, 6, OWNER_DMA, OWNER_DMA));
    plan_command(at + 4, 1'b0, command(OWN_RSVD, 6, OWNER_DMA, OWNER_ALU));
    plan_command(at + 5, 1'b1, command(OWN_RELEASE, 4, OWNER_NONE, OWNER_NONE));
    plan_command(at + 6, 1'b0, command(OWN_CLAIM, 4, OWNER_NONE, owner_e'(3'd6)));
    plan_command(at + 7, 1'b0, command(OWN_TRANSFER, 6, OWNER_DMA, OWNER_FE));
    plan_command(at + 8, 1'b1, command(OWN_TRANSFER, 6, OWNER_FE, OWNER_ALU));
    plan_command(at + 9, 1'b1, command(OWN_TRANSFER, 6, OWNER_FE, OWNER_ALU));
    wait_cycle(at + 11);
    expect_true(m_owner[6] == OWNER_ALU, "transfer after a rejected one");

    // Controller and host in one cycle on one bank, serialized by the decoder
    ctl_queue.push_back('{host: 1'b0, write: 1'b1, offset: 12'h000,
                        data: command(OWN_CLAIM, 4, OWNER_NONE, OWNER_MAC)});
    host_queue.push_back('{host: 1'b1, write: 1'b1, offset: 12'h000,
                         data: command(OWN_CLAIM, 4, OWNER_NONE, OWNER_FE)});
    at = cyc;
    wait_cycle(at + 5);
    expect_true(m_owner[4] == OWNER_MAC, "controller's command first");

    // Unknown offsets and a byte address
    at = cyc + 2;
    plan_read(at, 12'h008);
    plan_read(at + 1, 12'h001);
    plan_write(at + 2, 12'h080, 32'h1);
    plan_read(at + 3, 12'h000);
    plan_write(at + 4, 12'h004, 32'hFFFF_FFFF);
    plan_write(at + 5, 12'h048, 32'h1234_5678);
    plan_read(at + 6, 12'h048);
    plan_read(at + 7, 12'h04C);
    plan_write(at + 8, 12'h07C, 32'hFFFF_FFFE);
    plan_read(at + 9, 12'h004);
    wait_cycle(at + 12);
  endtask

  // Counter write in the cycle of an accepted step
  task automatic test_counter_race();
    longint unsigned at;
    quiesce(2);
    set_owner(7, OWNER_DMA);
    at = cyc + 2;
    plan_step(at, PORT_DMA, make_step(7, 1'b0, 1'b1, linear_one, 4));
    plan_write(at + 1, 12'h078, 32'h0000_0100);
    plan_read(at + 2, 12'h078);
    wait_cycle(at + 3);
    expect_true(regbus.rdata == 32'h0000_0100, "counter write wins over its cycle's samples");
  endtask

  // A store stream whose first step is refused leaves bank 4 at an earlier
  // stride-4 stream, so its later steps of 4 would put all their elements
  // into one sub-block. Such steps, and a stream opened with more elements
  // than its stride allows, are refused, write nothing and are not counted.
  task automatic test_subblock_clash();
    desc_t by_four = '{
        offset: 1020,
        stride: 4,
        mode: AMODE_LINEAR,
        cbase: 0,
        clen: 0,
        span: 0
    };
    desc_t by_one = '{offset: 200, stride: 1, mode: AMODE_LINEAR, cbase: 0, clen: 0, span: 0};
    desc_t by_two = '{
        offset: 3000,
        stride: 2,
        mode: AMODE_LINEAR,
        cbase: 0,
        clen: 0,
        span: 0
    };
    desc_t word_desc = '{
        offset: 1028,
        stride: 1,
        mode: AMODE_LINEAR,
        cbase: 0,
        clen: 0,
        span: 0
    };
    step_t marker;
    longint unsigned at;
    longint unsigned m;
    int unsigned clashes_before = n_clashes;
    quiesce(2);
    set_owner(4, OWNER_MAC);

    // Elements 0 and 1 of a stride-4 stream at 1020
    at = cyc + 2;
    plan_write(at, 12'h064, 32'h0);
    plan_step(at + 1, PORT_MAC_S, make_step(4, 1'b1, 1'b1, by_four, 1));
    plan_step(at + 2, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_four, 1));

    // Bank lent to the DMA for steps entering in m+2 and m+3
    m = at + 4;
    plan_command(m, 1'b0, command(OWN_TRANSFER, 4, OWNER_MAC, OWNER_DMA));
    plan_command(m + 2, 1'b0, command(OWN_TRANSFER, 4, OWNER_DMA, OWNER_MAC));
    plan_step(m + 2, PORT_MAC_S, make_step(4, 1'b1, 1'b1, by_one, 4));
    plan_step(m + 3, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_one, 4));
    plan_step(m + 4, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_one, 4));
    marker = make_step(4, 1'b1, 1'b0, by_one, 1);
    marker.fixed_data = 1'b1;
    marker.wdata[0] = 32'h5A5A_0404;
    plan_step(m + 5, PORT_MAC_S, marker);
    plan_step(m + 6, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_one, 2));
    plan_step(m + 7, PORT_MAC_S, make_step(4, 1'b1, 1'b1, by_two, 4));
    plan_step(m + 8, PORT_MAC_S, make_step(4, 1'b1, 1'b1, by_two, 2));
    plan_step(m + 9, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_two, 2));
    plan_step(m + 10, PORT_MAC_S, make_step(4, 1'b1, 1'b0, by_two, 3));
    plan_read(m + 14, 12'h064);
    plan_step(m + 16, PORT_MAC_A, make_step(4, 1'b0, 1'b1, word_desc, 1));

    // Refused in p+2: the first step by owner, then by sub-block
    wait_cycle(m + 4);
    expect_true(mon_refused[PORT_MAC_S] === 1'b1, "clash: first store not refused");
    for (int p = 3; p <= 10; p++) begin
      bit refused = p inside {3, 4, 6, 7, 10};
      wait_cycle(m + longint'(p) + 2);
      expect_true(mon_refused[PORT_MAC_S] === refused && own.refused[OWNER_MAC] === refused,
                  $sformatf(
                  "clash: store presented in m+%0d refused %b, expected %b",
                  p,
                  mon_refused[PORT_MAC_S],
                  refused
                  ));
    end

    // Samples written: 1 + 1 at stride 4, the marker, 2 + 2 at stride 2
    wait_cycle(m + 15);
    expect_true(regbus.rdata == 32'd7, $sformatf(
                "clash: XBAR_WR_COUNT(4) %0d, expected 7", regbus.rdata));

    // The marker is element 2 of the stride-4 stream
    wait_cycle(m + 19);
    expect_true(mon_rvalid[PORT_MAC_A] === 1'b1 && mon_rdata[PORT_MAC_A][0] === 32'h5A5A_0404,
                "clash: marker not at offset 1028");
    expect_true(n_clashes - clashes_before == 5, "clash: model did not see five clashes");
  endtask

  task automatic test_core_reset(input bit directed_first_step);
    longint unsigned at = cyc + 5;
    int              bank_dma = -1;
    plan_core[at]   = 1'b1;
    plan_core[at+6] = 1'b0;
    // A host claim for the ALU during core reset leaves the bank free
    for (int b = 0; b < NUM_BANKS; b++) if (m_owner[b] == OWNER_NONE) bank_dma = b;
    if (bank_dma >= 0) begin
      plan_command(at + 2, 1'b1, command(OWN_CLAIM, bank_dma, OWNER_NONE, OWNER_ALU));
    end
    wait_cycle(at + 2);
    for (int b = 0; b < NUM_BANKS; b++) begin
      expect_true(!is_core(m_owner[b]), "core reset left a cluster bank");
    end
    wait_cycle(at + 5);
    if (directed_first_step) begin
      // First cycle after core reset: a claim and an ALU step behind it
      random_on = 1'b0;
      plan_command(at + 6, 1'b0, command(OWN_CLAIM, 0, OWNER_NONE, OWNER_ALU));
      plan_step(at + 6, PORT_ALU_A, make_step(0, 1'b0, 1'b1, linear_one, 4));
      plan_step(at + 7, PORT_ALU_A, make_step(0, 1'b0, 1'b1, linear_one, 4));
      wait_cycle(at + 9);
      expect_true(mon_refused[PORT_ALU_A] === 1'b0, "ALU step after its claim");
      wait_cycle(at + 10);
      expect_true(mon_rvalid[PORT_ALU_A] === 1'b1, "ALU read after core reset");
    end
  endtask

  task automatic test_hard_reset();
    longint unsigned at = cyc + 3;
    plan_rst_n[at]   = 1'b0;
    plan_rst_n[at+4] = 1'b1;
    wait_cycle(at);
    hold_reset_traffic = 1'b1;
    random_on = 1'b0;
    ctl_queue.delete();
    host_queue.delete();
    wait_cycle(at + 3);
    hold_reset_traffic = 1'b0;
    // First cycle after reset: a step on a free bank and a claim
    plan_step(at + 4, PORT_DMA, make_step(3, 1'b0, 1'b1, linear_one, 4));
    plan_command(at + 4, 1'b0, command(OWN_CLAIM, 3, OWNER_NONE, OWNER_DMA));
    plan_step(at + 6, PORT_DMA, make_step(3, 1'b1, 1'b1, linear_one, 4));
    plan_read(at + 8, 12'h05C);
    wait_cycle(at + 6);
    expect_true(mon_refused[PORT_DMA] === 1'b1, "step on a free bank after reset");
    expect_true(own.owner[3] == OWNER_DMA, "claim in the first cycle after reset");
    wait_cycle(at + 9);
    expect_true(m_wr_count[3] == 32'd4, "write after reset counted");
  endtask

  // ==========================================================================
  // Counterexamples of the ownership models
  // ==========================================================================

  // Commands naming NONE as the current owner, on free banks
  task automatic test_xbar_cex_1();
    longint unsigned at;
    quiesce(2);
    expect_true(m_owner[0] == OWNER_NONE && m_owner[1] == OWNER_NONE, "banks 0 and 1 not free");
    at = cyc + 2;
    plan_command(at, 1'b0, command(OWN_RELEASE, 0, OWNER_NONE, OWNER_NONE));
    plan_command(at + 1, 1'b0, command(OWN_CLAIM, 0, OWNER_NONE, OWNER_ALU));
    plan_command(at + 2, 1'b1, command(OWN_TRANSFER, 1, OWNER_NONE, OWNER_MAC));
    plan_step(at + 3, PORT_ALU_A, make_step(0, 1'b0, 1'b1, linear_one, 1));
    wait_cycle(at);
    expect_true(regbus.err === 1'b1, "xbar_cex_1: RELEASE naming NONE accepted");
    wait_cycle(at + 1);
    expect_true(own.pending[0] === 1'b0, "xbar_cex_1: bank 0 in flight after a rejected RELEASE");
    expect_true(regbus.err === 1'b0, "xbar_cex_1: CLAIM rejected");
    wait_cycle(at + 2);
    expect_true(regbus.err === 1'b1, "xbar_cex_1: TRANSFER naming NONE accepted");
    wait_cycle(at + 4);
    expect_true(own.owner[1] == OWNER_NONE, "xbar_cex_1: bank 1 not free");
    wait_cycle(at + 5);
    expect_true(mon_refused[PORT_ALU_A] === 1'b0, "xbar_cex_1: ALU step refused");
    wait_cycle(at + 6);
    expect_true(mon_rvalid[PORT_ALU_A] === 1'b1, "xbar_cex_1: ALU read data missing in cycle 6");
  endtask

  // A read by the old owner and a write by the new owner in consecutive
  // cycles on one word, across a transfer and then within one owner
  task automatic test_xbar_cex_2();
    desc_t word_desc = '{
        offset: 1234,
        stride: 1,
        mode: AMODE_LINEAR,
        cbase: 0,
        clen: 0,
        span: 0
    };
    step_t write_step;
    logic [31:0] old_word;
    logic [31:0] new_word;
    longint unsigned m;
    quiesce(2);
    set_owner(0, OWNER_DMA);

    write_step = make_step(0, 1'b1, 1'b1, word_desc, 1);
    write_step.fixed_data = 1'b1;
    write_step.wdata[0] = rnd32();
    plan_step(cyc + 2, PORT_DMA, write_step);
    wait_cycle(cyc + 4);
    old_word = m_mem[0][1234];
    new_word = ~old_word;
    expect_true(old_word === write_step.wdata[0], "xbar_cex_2: word X not written");

    m = cyc + 2;
    plan_command(m, 1'b1, command(OWN_TRANSFER, 0, OWNER_DMA, OWNER_MAC));
    plan_step(m, PORT_DMA, make_step(0, 1'b0, 1'b1, word_desc, 1));
    write_step.wdata[0] = new_word;
    plan_step(m + 1, PORT_MAC_S, write_step);
    wait_cycle(m + 2);
    expect_true(mon_refused[PORT_DMA] === 1'b0, "xbar_cex_2: old owner's read refused");
    wait_cycle(m + 3);
    expect_true(mon_refused[PORT_MAC_S] === 1'b0, "xbar_cex_2: new owner's write refused");
    expect_true(mon_rvalid[PORT_DMA] === 1'b1 && mon_rdata[PORT_DMA][0] === old_word,
                "xbar_cex_2: DMA did not get the old word in m+3");
    wait_cycle(m + 4);
    expect_true(m_mem[0][1234] === new_word, "xbar_cex_2: word X does not hold the new word");

    m = cyc + 2;
    plan_step(m, PORT_MAC_A, make_step(0, 1'b0, 1'b1, word_desc, 1));
    write_step.wdata[0] = old_word;
    plan_step(m + 1, PORT_MAC_S, write_step);
    plan_step(m + 3, PORT_MAC_A, make_step(0, 1'b0, 1'b1, word_desc, 1));
    wait_cycle(m + 3);
    expect_true(mon_rvalid[PORT_MAC_A] === 1'b1 && mon_rdata[PORT_MAC_A][0] === new_word,
                "xbar_cex_2: MAC A did not read before the write");
    wait_cycle(m + 6);
    expect_true(mon_rvalid[PORT_MAC_A] === 1'b1 && mon_rdata[PORT_MAC_A][0] === old_word,
                "xbar_cex_2: the write did not land");
  endtask

  // Random commands still in flight would race the ownership set-up
  task automatic run_random(input int unsigned cycles);
    quiesce(2);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (m_owner[b] == OWNER_NONE) set_owner(b, owner_e'(1 + rnd(4)));
    end
    random_on = 1'b1;
    repeat (cycles) next_cycle();
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    automatic int unsigned seed = 1;
    automatic string       test_name;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = rng_state ^ (64'(seed) * 64'h2545_F491_4F6C_DD1D);
    end
    $display("tb_xbar: seed %0d", seed);

    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_lock[b] = -1;
      bank_stepped[b] = -1;
      for (int o = 0; o < 4096; o++) m_mem[b][o] = 'x;
      for (int w = 0; w < NUM_OWNERS; w++) last_present[w][b] = -100;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      port_on[i] = 1'b1;
      drv_req[i] = 1'b0;
      drv_open[i] = 1'b0;
      drv_write[i] = 1'b0;
      drv_bank[i] = '0;
      drv_desc[i] = '0;
      drv_count[i] = 3'd1;
      drv_wdata[i] = '0;
      streams[i].active = 1'b0;
    end
    for (int k = 1; k <= 4; k++) n_count_size[k] = 0;
    for (int k = 0; k < 4; k++) n_mode_steps[k] = 0;
    for (int i = 0; i < NUM_PORTS; i++) n_port_steps[i] = 0;
    rb_req   = 1'b0;
    rb_we    = 1'b0;
    rb_host  = 1'b0;
    rb_addr  = '0;
    rb_wdata = '0;
    core_rst = 1'b0;
    core_rst_next = 1'b0;
    rst_n    = 1'b0;
    exp_rdata = '0;
    model_hard_reset();
    plan_rst_n[8] = 1'b1;
    wait_cycle(10);

    if ($value$plusargs("test=%s", test_name)) begin
      $display("tb_xbar: test %s", test_name);
      if (test_name == "xbar_cex_1") test_xbar_cex_1();
      else if (test_name == "xbar_cex_2") test_xbar_cex_2();
      else mbp_tb_pkg::note_error($sformatf("unknown test '%s'", test_name));
      finish_run(1'b0);
    end

    test_preload();
    test_xbar_cex_2();
    test_drain();
    test_circular_wrap();
    test_collision();
    test_refusals();
    test_commands();
    test_counter_race();
    test_subblock_clash();
    run_random(RANDOM_CYCLES);
    test_core_reset(1'b0);
    run_random(RANDOM_CYCLES / 4);
    quiesce(2);
    set_owner(0, OWNER_ALU);
    test_core_reset(1'b1);
    run_random(RANDOM_CYCLES / 2);
    test_hard_reset();
    test_xbar_cex_1();
    test_preload();
    run_random(RANDOM_CYCLES);
    quiesce(6);
    finish_run(1'b1);
  end

  task automatic finish_run(input bit full);
    // Coverage of the directed goals
    if (full) begin
      for (int k = 1; k <= 4; k++) begin
        expect_true(n_count_size[k] > 0, $sformatf("no step of %0d", k));
      end
      for (int k = 0; k < 4; k++) begin
        expect_true(n_mode_steps[k] > 0, $sformatf("no step in mode %0d", k));
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        expect_true(n_port_steps[i] > 0, $sformatf("port %0d idle", i));
      end
      expect_true(n_refused > 0 && n_cmd_rejected > 0 && n_drained > 0 && n_clashes > 0,
                  "a goal was not reached");
    end
    expect_true(mbp_tb_pkg::pending_expected_errors() == 0, "an armed check never fired");

    $display("tb_xbar: %0d cycles, %0d steps accepted, %0d refused, %0d drained reads", cyc,
             n_accepted, n_refused, n_drained);
    $display("tb_xbar: commands %0d accepted, %0d rejected, %0d collisions, %0d wraps in a step",
             n_cmd_ok, n_cmd_rejected, n_collisions, n_step_wraps);
    $display("tb_xbar: %0d steps refused for a sub-block clash", n_clashes);
    $display("tb_xbar: steps by size %0d %0d %0d %0d, by mode %0d %0d %0d %0d", n_count_size[1],
             n_count_size[2], n_count_size[3], n_count_size[4], n_mode_steps[0], n_mode_steps[1],
             n_mode_steps[2], n_mode_steps[3]);
    if (mbp_tb_pkg::error_count != 0) begin
      $display("TEST FAILED: %0d errors, first: %s", mbp_tb_pkg::error_count,
               mbp_tb_pkg::first_error);
      $fatal(1, "tb_xbar: failed");
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
