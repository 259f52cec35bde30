// Bench pieces of the input port controller's benches: ATM header checks of ITU-T I.432
// computed independently, the block bench's connections and cells, per-frame acknowledgement
// patterns, and receivers of fabric cells on an input link (routing byte first) or an output
// link (tag).
package ucs_ipc_tb_pkg;

  localparam logic [7:0] HecPoly = 8'h07;  // x^8 + x^2 + x + 1, the x^8 term implied
  localparam logic [7:0] HecCoset = 8'h55;
  localparam logic [7:0] LinkCrcInit = 8'hFF;
  localparam int HeaderBits = 40;  // four header octets and the HEC
  localparam int LinkCellBytes = 57;  // routing byte .. CRC
  localparam int DeliveredBytes = 54;  // tag .. CRC, what an element delivers

  // The checks are static methods of a class: the simulator emits a class method once, but
  // copies a package function, its loops unrolled, into every caller (a single-bit error
  // search is 40 header checks of 32 CRC steps each).
  // verilator lint_off DECLFILENAME
  class ucs_ipc_hec;
    // verilator lint_on DECLFILENAME

    // Bit-serial CRC-8 step, MSB first, from the generator polynomial.
    static function logic [7:0] crc8_step(logic [7:0] crc, logic [7:0] data);
      logic feedback;
      for (int bit_no = 7; bit_no >= 0; bit_no--) begin
        feedback = crc[7] ^ data[bit_no];
        crc = {crc[6:0], 1'b0};
        if (feedback) crc = crc ^ HecPoly;
      end
      return crc;
    endfunction

    static function logic [7:0] hec_of(logic [31:0] header);
      logic [7:0] crc = 8'h00;
      for (int octet = 0; octet < 4; octet++) crc = crc8_step(crc, header[31-8*octet-:8]);
      return crc ^ HecCoset;
    endfunction

    // The 40 received header bits, octet 1 first in bits 39:32, the HEC in 7:0.
    static function bit header_ok(logic [39:0] received);
      return hec_of(received[39:8]) == received[7:0];
    endfunction

    // Which single bit, flipped, makes the header correct: by trying all 40 (not through a
    // syndrome table, so that it is independent of the design's method); -1 if none does.
    static function int single_bit_error(logic [39:0] received);
      logic [39:0] trial;
      if (header_ok(received)) return -1;
      for (int bit_no = 0; bit_no < HeaderBits; bit_no++) begin
        trial = received ^ (40'd1 << bit_no);
        if (header_ok(trial)) return bit_no;
      end
      return -1;
    endfunction

    // Fabric link CRC over the tag and the 52 header and payload bytes.
    static function logic [7:0] link_crc(logic [7:0] bytes[$]);
      logic [7:0] crc = LinkCrcInit;
      foreach (bytes[k]) crc = crc8_step(crc, bytes[k]);
      return crc;
    endfunction
  endclass

  // One entry of the controller's connection table as the bench programs it.
  typedef struct {
    logic [11:0] vpi;
    logic [15:0] vci;
    logic [3:0]  dest;
    bit          prio;
    logic [11:0] ovpi;
    logic [15:0] ovci;
    bit          valid;
  } ipc_conn_t;

  // The block bench's connections and the UTOPIA entries of cells on them: each push method
  // leaves its entry's words (bit 8 the start flag) in words for the bench to hand to the PHY
  // model. The cell builders are methods of a class because the simulator emits a class method
  // once, but copies a module function, its loops unrolled, into every call site.
  // verilator lint_off DECLFILENAME
  class ucs_ipc_cell_builder;
    // verilator lint_on DECLFILENAME
    int hdr_format, vpi_bits, vci_bits, vpi_width, entries;
    ipc_conn_t conns[];
    logic [8:0] words[$];
    // the bench reads these through a handle, some only when a run fails
    // verilator lint_off UNUSEDSIGNAL
    int cells_sent = 0, hits_sent = 0, misses_sent = 0, unassigned_sent = 0, hec_bad_sent = 0;
    // verilator lint_on UNUSEDSIGNAL

    function new(int hdr_format_p, int vpi_bits_p, int vci_bits_p);
      hdr_format = hdr_format_p;
      vpi_bits = vpi_bits_p;
      vci_bits = vci_bits_p;
      vpi_width = hdr_format != 0 ? 12 : 8;
      entries = 1 << (vpi_bits + vci_bits);
      conns = new[entries];
    endfunction

    // A connection for every index: its VPI and VCI carry the index in their low bits.
    function ipc_conn_t random_conn(int index, bit valid);
      ipc_conn_t c;
      logic [4:0] bits = 5'($urandom);
      int rest = index;
      c.vci = 16'($urandom);
      c.vpi = 12'($urandom) & ((12'd1 << vpi_width) - 1);
      for (int b = 0; b < vci_bits; b++) begin
        c.vci[b] = rest[0];
        rest = rest >> 1;
      end
      for (int b = 0; b < vpi_bits; b++) begin
        c.vpi[b] = rest[0];
        rest = rest >> 1;
      end
      // never the unassigned header: a non-zero VCI above the index bits
      if (c.vpi == 0 && c.vci == 0) c.vci[15] = 1'b1;
      c.dest  = bits[3:0];
      c.prio  = bits[4];
      c.ovpi  = 12'($urandom);
      c.ovci  = 16'($urandom);
      c.valid = valid;
      return c;
    endfunction

    // Unassigned (ITU-T I.361: VPI 0, VCI 0, CLP 0, whatever the GFC and PT bits) or idle
    // (ITU-T I.432: 0x0000_0001): the header masks of the specification's "Unassigned and idle
    // cells", per header format.
    function bit unassigned_or_idle(logic [31:0] h);
      logic [31:0] mask = hdr_format != 0 ? 32'hFFFF_FFF1 : 32'h0FFF_FFF1;
      return (h & mask) == 32'h0 || h == 32'h0000_0001;
    endfunction

    function logic [31:0] header_of(logic [11:0] vpi, logic [15:0] vci, logic [2:0] pt, bit clp,
                                    logic [3:0] gfc);
      if (hdr_format != 0) return {vpi, vci, pt, clp};
      return {gfc, vpi[7:0], vci, pt, clp};
    endfunction

    // A header on a connection with random fields, drawn in this order: GFC (UNI headers only,
    // an NNI header has none), CLP (unless clp is 0 or 1), PT.
    function logic [31:0] random_header(ipc_conn_t c, int clp);
      logic [3:0] gfc = 4'h0;
      bit clp_bit;
      logic [2:0] pt;
      if (hdr_format == 0) gfc = 4'($urandom);
      clp_bit = clp < 0 ? 1'($urandom) : 1'(clp);
      pt = 3'($urandom);
      return header_of(c.vpi, c.vci, pt, clp_bit, gfc);
    endfunction

    // A 53-octet cell: the header (octet 1 in 31:24, with the start flag), the HEC and 48
    // payload octets, the first two the cell's number.
    function void cell_words(logic [31:0] header, logic [7:0] hec);
      words.delete();
      for (int octet = 0; octet < 4; octet++) words.push_back({octet == 0, header[31-8*octet-:8]});
      words.push_back({1'b0, hec});
      words.push_back({1'b0, 8'(cells_sent >> 8)});
      words.push_back({1'b0, 8'(cells_sent)});
      for (int k = 2; k < 48; k++) words.push_back({1'b0, 8'($urandom)});
      cells_sent++;
    endfunction

    // A valid connection's index (the table must have one).
    function int valid_index(int want_prio);
      int index;
      for (int tries = 0; tries < 10000; tries++) begin
        index = $urandom_range(0, entries - 1);
        if (conns[index].valid && (want_prio < 0 || int'(conns[index].prio) == want_prio))
          return index;
      end
      return 0;
    endfunction

    // A cell on a connection (valid or not): clp, pt and gfc random unless given.
    function void push_conn_cell(int index, int clp);
      ipc_conn_t c = conns[index];
      logic [31:0] h = random_header(c, clp);
      cell_words(h, ucs_ipc_hec::hec_of(h));
    endfunction

    function void push_hit(int want_prio, int clp);
      push_conn_cell(valid_index(want_prio), clp);
      hits_sent++;
    endfunction

    // A miss: an invalid entry, or a valid entry's index with other high VPI or VCI bits.
    function void push_miss();
      int index = $urandom_range(0, entries - 1);
      ipc_conn_t c = conns[index];
      logic [31:0] h;
      if (c.valid) c.vci = c.vci ^ 16'h8000;  // the index bits stay, the match fails
      h = random_header(c, -1);
      // VCI bit 6 lies above the index bits of the bench's configurations: the same entry, a miss
      if (unassigned_or_idle(h)) h[10] = 1'b1;
      cell_words(h, ucs_ipc_hec::hec_of(h));
      misses_sent++;
    endfunction

    // With clp 1 the idle cell; with clp 0 an unassigned cell with random PT bits and, in the
    // UNI format, random GFC bits.
    function void push_unassigned(bit clp);
      logic [3:0] gfc = hdr_format == 0 ? 4'($urandom) : 4'h0;
      logic [2:0] pt = 3'($urandom);
      if (clp) begin
        push_header(32'h0000_0001);
        unassigned_sent++;
      end else begin
        push_unassigned_fields(gfc, pt);
      end
    endfunction

    // An unassigned cell with the given GFC (UNI only) and PT bits.
    function void push_unassigned_fields(logic [3:0] gfc, logic [2:0] pt);
      push_header(header_of(12'h000, 16'h0000, pt, 1'b0, gfc));
      unassigned_sent++;
    endfunction

    // A cell with the given header and its HEC.
    function void push_header(logic [31:0] header);
      cell_words(header, ucs_ipc_hec::hec_of(header));
    endfunction

    // A hit cell with the given bits of the 40-bit header code word flipped; returns 1 when
    // the received word has a single-bit error's syndrome (found by trying every bit).
    function bit push_errored(int index, int bit_a, int bit_b);
      ipc_conn_t c = conns[index];
      logic [31:0] h = random_header(c, -1);
      logic [39:0] word = {h, ucs_ipc_hec::hec_of(h)};
      if (bit_a >= 0) word[bit_a] = !word[bit_a];
      if (bit_b >= 0) word[bit_b] = !word[bit_b];
      cell_words(word[39:8], word[7:0]);
      hec_bad_sent++;
      return ucs_ipc_hec::single_bit_error(word) >= 0;
    endfunction

    // An entry of any length from a start flag (short below 53, long above).
    function void push_length(int octets, bit with_soc);
      ipc_conn_t c = conns[valid_index(-1)];
      logic [31:0] h = header_of(c.vpi, c.vci, 3'h0, 1'b0, 4'h0);
      logic [7:0] hec = ucs_ipc_hec::hec_of(h);
      words.delete();
      for (int k = 0; k < octets; k++) begin
        logic [7:0] value = k < 4 ? h[31-8*k-:8] : (k == 4 ? hec : 8'($urandom));
        words.push_back({with_soc && k == 0, value});
      end
    endfunction
  endclass

  // Acknowledgement level per frame: always, never, K of every M frames, random with a
  // probability, or an explicit list of levels (then repeated).
  typedef enum int {
    ACK_ALWAYS,
    ACK_NEVER,
    ACK_K_OF_M,
    ACK_RANDOM,
    ACK_LIST
  } ack_mode_e;

  // verilator lint_off DECLFILENAME
  class ucs_ipc_ack_pattern;
    // verilator lint_on DECLFILENAME
    ack_mode_e mode = ACK_ALWAYS;
    int k = 1, m = 1, pct = 100;
    bit levels[$];
    int frame = 0;

    function bit next_level();
      bit level;
      case (mode)
        ACK_NEVER:  level = 0;
        ACK_K_OF_M: level = (frame % m) < k;
        ACK_RANDOM: level = $urandom_range(0, 99) < pct;
        ACK_LIST:   level = levels.size() > 0 ? levels[frame%levels.size()] : 1'b1;
        default:    level = 1;
      endcase
      frame++;
      return level;
    endfunction
  endclass

  // One cell as taken off a link.
  typedef struct {
    longint     start_edge;  // edge of the routing byte (input link) or the tag (output link)
    longint     frame_t0;    // the frame start of the frame it was seen in
    logic [7:0] routing;     // input link only
    logic [7:0] pad[2];
    logic [7:0] tag;
    logic [7:0] data[52];    // header octets 1 to 4, payload
    logic [7:0] crc;
    bit         crc_ok;
    bit         complete;    // all bytes up to the CRC seen before the frame ended
  } link_cell_t;

  // Takes cells off an input link as a transmitter sends them: a non-zero byte outside a cell
  // is a routing byte, the cell is the 57 bytes from it. A frame start that comes while a cell
  // is cut is ended by the user with finish(0), since only the transmitter's rules say whether
  // a frame start cut it.
  class ucs_ipc_link_decoder;
    bit in_cell = 0;
    int count = 0;
    link_cell_t cur;
    link_cell_t cells[$];
    longint last_t0 = -1;

    function void step(longint edge_no, bit frame_start, logic [7:0] value);
      if (frame_start) last_t0 = edge_no;
      if (!in_cell) begin
        if (value != 8'h00) begin
          in_cell = 1;
          count = 1;
          cur.start_edge = edge_no;
          cur.frame_t0 = last_t0;
          cur.routing = value;
          cur.complete = 0;
          cur.crc_ok = 0;
        end
        return;
      end
      case (count)
        1, 2: cur.pad[count-1] = value;
        3: cur.tag = value;
        LinkCellBytes - 1: cur.crc = value;
        default: cur.data[count-4] = value;
      endcase
      count++;
      if (count == LinkCellBytes) finish(1);
    endfunction

    // The cell ends: complete, or cut (the user's call).
    function void finish(bit complete);
      logic [7:0] covered[$];
      covered.push_back(cur.tag);
      foreach (cur.data[k]) covered.push_back(cur.data[k]);
      cur.complete = complete;
      cur.crc_ok   = complete && ucs_ipc_hec::link_crc(covered) == cur.crc;
      cells.push_back(cur);
      in_cell = 0;
      count   = 0;
    endfunction
  endclass

  // Receiver of one fabric or element output link, after the fabric link specification's
  // receiver framing: frame [b, b') with b = t0 + rx_offset; a cell is the first byte with
  // bit 0 set inside [b + 3, b'), followed by 53 bytes; a frame that ends first truncates it;
  // any other non-zero byte inside the frame is stray.
  class ucs_ipc_link_receiver;
    longint rx_offset = 3;
    longint pending_t0[$];
    longint frame_t0 = -1;
    longint b_edge = -1;
    bit in_cell = 0, cell_seen = 0;
    int count = 0;
    link_cell_t cur;
    link_cell_t cells[$];
    int stray = 0, truncated = 0, crc_errors = 0;

    // Call at every edge with frame_start and the output byte of that edge.
    function void step(longint edge_no, bit frame_start, logic [7:0] value);
      // a frame start before b of its frame restarts the count: the old boundary never happens
      if (frame_start) begin
        while (pending_t0.size() > 0 && edge_no < pending_t0[$] + rx_offset)
        void'(pending_t0.pop_back());
        pending_t0.push_back(edge_no);
      end
      if (pending_t0.size() > 0 && edge_no == pending_t0[0] + rx_offset) begin
        if (in_cell) begin
          truncated++;
          close(0);
        end
        frame_t0 = pending_t0.pop_front();
        b_edge = edge_no;
        cell_seen = 0;
      end
      if (b_edge < 0) return;
      if (in_cell) begin
        if (count < DeliveredBytes - 1) cur.data[count-1] = value;
        else cur.crc = value;
        count++;
        if (count == DeliveredBytes) close(1);
      end else if (!cell_seen && value[0] && edge_no >= b_edge + 3) begin
        in_cell = 1;
        cell_seen = 1;
        count = 1;
        cur.start_edge = edge_no;
        cur.frame_t0 = frame_t0;
        cur.tag = value;
        cur.routing = 8'h00;
      end else if (value != 8'h00) begin
        stray++;
      end
    endfunction

    function void close(bit complete);
      logic [7:0] covered[$];
      covered.push_back(cur.tag);
      foreach (cur.data[k]) covered.push_back(cur.data[k]);
      cur.complete = complete;
      cur.crc_ok   = complete && ucs_ipc_hec::link_crc(covered) == cur.crc;
      if (complete && !cur.crc_ok) crc_errors++;
      cells.push_back(cur);
      in_cell = 0;
      count   = 0;
    endfunction
  endclass

endpackage
