// AXI4 subordinate memory model with sparse storage, random latency and error injection.
module izs_axi_mem_model #(
    parameter int ID_W   = 6,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256
) (
    input logic clk,
    input logic rst_n,

    // WRITE ADDRESS
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,

    // WRITE DATA
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,

    // WRITE RESPONSE
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    // READ ADDRESS
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,

    // READ DATA
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t addr;
    int beats;
    int sent;
    longint due;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    longint due;
  } bresp_t;

  // KNOBS
  // The testbench sets these directly or through the tasks below.
  int rd_lat_min = 400;
  int rd_lat_max = 400;
  int wr_lat_min = 40;
  int wr_lat_max = 40;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;  // chance of offering a read beat in a cycle
  bit interleave = 1'b1;
  int rd_err_pct = 0;  // random error chance per read burst, in percent
  int wr_err_pct = 0;
  int max_outstanding = 64;  // arready stays low beyond this many reads

  // STATISTICS
  int rd_outstanding = 0;
  int rd_outstanding_peak = 0;
  longint rd_bursts = 0;
  longint wr_bursts = 0;
  longint rd_beats = 0;
  longint wr_beats = 0;
  int protocol_errors = 0;

  // STORAGE
  data_t mem[addr_t];
  logic [1:0] rd_err_map[addr_t];
  logic [1:0] wr_err_map[addr_t];
  logic [1:0] rd_err_log[addr_t];  // burst address -> response given
  logic [1:0] wr_err_log[addr_t];

  burst_t rd_q[$];
  burst_t aw_q[$];
  bresp_t b_q[$];
  longint cycle = 0;
  int r_cur = -1;
  int w_beat = 0;

  // BACKDOOR
  function automatic addr_t beat_key(addr_t addr);
    return addr >> BEAT_SHIFT;
  endfunction

  // Unwritten beats read as a hash of their address, so a wrong address shows in the data.
  function automatic data_t default_beat(addr_t addr);
    data_t value;
    logic [63:0] seed;
    seed = 64'h9E37_79B9_7F4A_7C15 ^ 64'(beat_key(addr));
    for (int i = 0; i < DATA_W / 32; i++) begin
      seed = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
      value[i*32+:32] = seed[63:32];
    end
    return value;
  endfunction

  function automatic data_t peek(addr_t addr);
    addr_t key = beat_key(addr);
    if (mem.exists(key)) return mem[key];
    return default_beat(addr);
  endfunction

  function automatic bit written(addr_t addr);
    return mem.exists(beat_key(addr));
  endfunction

  function automatic void poke(addr_t addr, data_t value);
    mem[beat_key(addr)] = value;
  endfunction

  // An injected error answers the next burst that starts at that address, once.
  function automatic void inject_rd_err(addr_t burst_addr, logic [1:0] resp);
    rd_err_map[burst_addr] = resp;
  endfunction

  function automatic void inject_wr_err(addr_t burst_addr, logic [1:0] resp);
    wr_err_map[burst_addr] = resp;
  endfunction

  function automatic void clear_injections();
    rd_err_map.delete();
    wr_err_map.delete();
  endfunction

  function automatic void set_rd_latency(int lo, int hi);
    rd_lat_min = lo;
    rd_lat_max = hi;
  endfunction

  function automatic int pick(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [1:0] random_err(int pct);
    if (pct > 0 && int'($urandom % 100) < pct) return ($urandom % 2) ? 2'b10 : 2'b11;
    return 2'b00;
  endfunction

  // A burst may send when its latency has passed and no older burst of its ID waits.
  function automatic bit eligible(int index);
    if (rd_q[index].due > cycle) return 1'b0;
    for (int i = 0; i < index; i++) begin
      if (rd_q[i].id == rd_q[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int choose_read();
    int candidates[$];
    if (!interleave && r_cur >= 0) return r_cur;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (eligible(i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic void check_burst(string kind, addr_t addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    int bytes = (int'(len) + 1) * BEAT_BYTES;
    if (size != 3'(BEAT_SHIFT) || burst != 2'b01) begin
      $error("%s burst at %h: size %0d burst %0d", kind, addr, size, burst);
      protocol_errors++;
    end
    if (addr[BEAT_SHIFT-1:0] != '0) begin
      $error("%s burst at %h not beat aligned", kind, addr);
      protocol_errors++;
    end
    if ((int'(addr[11:0]) + bytes) > 4096) begin
      $error("%s burst at %h of %0d bytes crosses 4 KiB", kind, addr, bytes);
      protocol_errors++;
    end
  endfunction

  // CHANNELS
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      r_cur = -1;
      w_beat = 0;
      rd_outstanding = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      cycle++;

      // read address
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", araddr, arlen, arsize, arburst);
        b.id = arid;
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        b.sent = 0;
        b.due = cycle + longint'(pick(rd_lat_min, rd_lat_max));
        if (rd_err_map.exists(araddr)) begin
          b.resp = rd_err_map[araddr];
          rd_err_map.delete(araddr);
        end else begin
          b.resp = random_err(rd_err_pct);
        end
        if (b.resp != 2'b00) rd_err_log[araddr] = b.resp;
        rd_q.push_back(b);
        rd_bursts++;
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_peak) rd_outstanding_peak = rd_outstanding;
      end

      // read data
      if (rvalid && rready) begin
        rd_q[r_cur].sent++;
        rd_beats++;
        if (rd_q[r_cur].sent == rd_q[r_cur].beats) begin
          rd_q.delete(r_cur);
          rd_outstanding--;
          r_cur = -1;
        end
      end
      if (!rvalid || rready) begin
        int n;
        n = (int'($urandom % 100) < r_valid_pct) ? choose_read() : -1;
        if (!interleave && r_cur >= 0) n = r_cur;
        if (n >= 0) begin
          addr_t a;
          a = rd_q[n].addr + addr_t'(rd_q[n].sent * BEAT_BYTES);
          r_cur = n;
          rvalid <= 1'b1;
          rid <= rd_q[n].id;
          rdata <= peek(a);
          rresp <= rd_q[n].resp;
          rlast <= rd_q[n].sent == rd_q[n].beats - 1;
        end else begin
          rvalid <= 1'b0;
          rid <= 'x;
          rdata <= 'x;
          rresp <= 'x;
          rlast <= 'x;
        end
      end
      arready <= (int'($urandom % 100) < ar_ready_pct) && (rd_outstanding < max_outstanding);

      // write address
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awaddr, awlen, awsize, awburst);
        b.id = awid;
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.sent = 0;
        b.due = 0;
        if (wr_err_map.exists(awaddr)) begin
          b.resp = wr_err_map[awaddr];
          wr_err_map.delete(awaddr);
        end else begin
          b.resp = random_err(wr_err_pct);
        end
        if (b.resp != 2'b00) wr_err_log[awaddr] = b.resp;
        aw_q.push_back(b);
      end
      awready <= int'($urandom % 100) < aw_ready_pct;

      // write data, which waits for its address
      if (wvalid && wready) begin
        addr_t a;
        data_t old;
        a   = aw_q[0].addr + addr_t'(aw_q[0].sent * BEAT_BYTES);
        old = peek(a);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (wstrb[i]) old[i*8+:8] = wdata[i*8+:8];
        end
        poke(a, old);
        wr_beats++;
        aw_q[0].sent++;
        if (wlast != (aw_q[0].sent == aw_q[0].beats)) begin
          $error("write burst at %h: WLAST %0d at beat %0d of %0d", aw_q[0].addr, wlast,
                 aw_q[0].sent, aw_q[0].beats);
          protocol_errors++;
        end
        if (aw_q[0].sent == aw_q[0].beats) begin
          bresp_t r;
          r.id   = aw_q[0].id;
          r.resp = aw_q[0].resp;
          r.due  = cycle + longint'(pick(wr_lat_min, wr_lat_max));
          b_q.push_back(r);
          wr_bursts++;
          aw_q.pop_front();
        end
      end
      wready <= (aw_q.size() > 0) && (int'($urandom % 100) < w_ready_pct);

      // write response, in completion order
      if (bvalid && bready) begin
        b_q.pop_front();
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle) begin
          bvalid <= 1'b1;
          bid <= b_q[0].id;
          bresp <= b_q[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
