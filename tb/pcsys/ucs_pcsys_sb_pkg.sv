// Scoreboard of the port-controller system bench: the bench's own connection tables, every
// cell a line PHY sent, and every cell a line PHY received. A received cell must be a sent one,
// at the port its connection names, with the translated header and a correct HEC, not
// duplicated and in order per connection; a cell never received is a loss that the blocks'
// drop counters must account for.
// verilator lint_off DECLFILENAME
package ucs_pcsys_sb_pkg;
  import ucs_sys_tb_pkg::*;

  // What the bench deliberately sent: a good cell, or one that an input port controller must
  // drop (or correct) and count under a named counter
  typedef enum int {
    KindGood,
    KindHecOneBit,   // single header bit flipped: corrected with correction on, else dropped
    KindHecMulti,    // two header bits flipped: always dropped as an HEC error
    KindUnassigned,  // unassigned (VPI 0, VCI 0, CLP 0, any GFC and PT) or idle, correct HEC
    KindMiss,        // VPI/VCI of no connection, correct HEC
    KindShort,       // fewer than 53 bytes before the next start of cell
    KindLong         // more than 53 bytes
  } cell_kind_e;
  localparam int NumKinds = 7;

  // Payload identification: marker, source port, connection index, sequence number (4 bytes),
  // check byte; the other 41 bytes are random
  localparam bit [7:0] IdMarker = 8'hA5;
  localparam int IdBytes = 8;

  // The classes' members are read and written through handles by the bench and its other
  // classes, which the unused-signal lint does not follow
  // verilator lint_off UNUSEDSIGNAL
  class pcsys_cell;
    int conn_id;
    int seq;
    cell_kind_e kind;
    bit [31:0] header;  // as sent, before any deliberate bit error
    bit [7:0] payload[48];
    bit prio;
    bit clp;
    realtime sent_at;  // start of cell as the input port controller sampled it
  endclass

  class pcsys_conn;
    int id;
    int src;
    int index;  // connection number within its source port
    int dest;
    bit prio;
    int in_vpi;
    int in_vci;
    int out_vpi;
    int out_vci;
    int next_seq = 0;
    pcsys_cell expect_q[$];
    int sent = 0;
    int delivered = 0;
    int lost = 0;
    int lost_clp = 0;
  endclass

  // verilator lint_on UNUSEDSIGNAL

  // A delivered cell: its output port, priority, and the times of its start of cell in and out
  typedef struct {
    int port;
    bit prio;
    realtime sent_at;
    realtime received_at;
  } delivery_t;

  class pcsys_sb;
    delivery_t delivered_log[$];
    bit nni;  // header format: UNI (GFC, 8-bit VPI) or NNI (12-bit VPI)
    pcsys_conn conns[$];
    pcsys_conn conn_by_key[int];
    // per port and kind: cells sent; per port: delivered from and at, lost from
    int sent_kind[][NumKinds];
    int sent_total[];
    int delivered_from[];
    int delivered_at[];
    int lost_from[];
    int lost_prio_from[][2];
    int received_at[];
    int errors = 0;
    string first_error = "";
    int max_printed = 10;
    ucs_sys_stat latency_ns[2];  // per priority, start of cell in to start of cell out
    ucs_sys_stat latency_port_ns[][2];

    function new(int num_ports, bit nni_format);
      nni = nni_format;
      sent_kind = new[num_ports];
      sent_total = new[num_ports];
      delivered_from = new[num_ports];
      delivered_at = new[num_ports];
      lost_from = new[num_ports];
      lost_prio_from = new[num_ports];
      received_at = new[num_ports];
      latency_port_ns = new[num_ports];
      for (int p = 0; p < num_ports; p++) begin
        for (int k = 0; k < NumKinds; k++) sent_kind[p][k] = 0;
        sent_total[p] = 0;
        delivered_from[p] = 0;
        delivered_at[p] = 0;
        lost_from[p] = 0;
        lost_prio_from[p][0] = 0;
        lost_prio_from[p][1] = 0;
        received_at[p] = 0;
        latency_port_ns[p][0] = new();
        latency_port_ns[p][1] = new();
      end
      latency_ns[0] = new();
      latency_ns[1] = new();
    endfunction

    function void error(string what);
      errors++;
      if (first_error == "") first_error = what;
      if (errors <= max_printed) $display("ERROR %0t: %s", $realtime, what);
    endfunction

    // ---------------------------------------------------------------- connections
    function pcsys_conn add_conn(int src, int index, int dest, bit prio, int in_vpi, int in_vci,
                                 int out_vpi, int out_vci);
      pcsys_conn conn;
      conn = new();
      conn.id = conns.size();
      conn.src = src;
      conn.index = index;
      conn.dest = dest;
      conn.prio = prio;
      conn.in_vpi = in_vpi;
      conn.in_vci = in_vci;
      conn.out_vpi = out_vpi;
      conn.out_vci = out_vci;
      conns.push_back(conn);
      conn_by_key[src*256+index] = conn;
      return conn;
    endfunction

    function bit [31:0] make_header(bit [3:0] gfc, bit [11:0] vpi, bit [15:0] vci, bit [2:0] pt,
                                    bit clp);
      if (nni) return {vpi, vci, pt, clp};
      return {gfc, vpi[7:0], vci, pt, clp};
    endfunction

    // A header that the input port controller drops as unassigned or idle without a lookup
    // (its specification, "Unassigned and idle cells"): the unassigned cell of ITU-T I.361 is
    // VPI 0, VCI 0 and CLP 0 whatever the GFC (UNI) and PT bits; the idle cell of I.432 is the
    // header 0x0000_0001. Computed from the header's fields.
    function bit dropped_unlooked(bit [31:0] header);
      bit [11:0] vpi;
      bit [15:0] vci;
      vpi = nni ? header[31:20] : {4'h0, header[27:20]};
      vci = header[19:4];
      if (header == 32'h0000_0001) return 1'b1;
      return vpi == 0 && vci == 0 && header[0] == 1'b0;
    endfunction

    // The rule against the worked headers of the specification and of I.361: returns what is
    // wrong, or an empty string
    function string rule_problem();
      bit [31:0] dropped  [$];
      bit [31:0] looked_up[$];
      dropped = '{32'h0000_0000, 32'h0000_0001, 32'h0000_0004, 32'h0000_000E};
      looked_up = '{
          32'h0000_0003,
          32'h0000_000F,
          32'h0000_0010,
          32'h0010_0000,
          32'h0000_0005,
          32'h5000_0001
      };
      if (nni) looked_up.push_back(32'h5000_0000);
      else dropped.push_back(32'h5000_0000);
      if (nni) looked_up.push_back(32'hF000_000E);
      else dropped.push_back(32'hF000_000E);
      foreach (dropped[k])
      if (!dropped_unlooked(dropped[k]))
        return $sformatf("header %h not taken as unassigned or idle", dropped[k]);
      foreach (looked_up[k])
      if (dropped_unlooked(looked_up[k]))
        return $sformatf("header %h taken as unassigned or idle", looked_up[k]);
      return "";
    endfunction

    // The header a connection's cell must leave with: VPI and VCI translated, GFC (UNI), PT
    // and CLP kept (the architecture, "Header translation")
    function bit [31:0] translated(pcsys_conn conn, bit [3:0] gfc, bit [3:0] pt_clp);
      if (nni) return {12'(conn.out_vpi), 16'(conn.out_vci), pt_clp};
      return {gfc, 8'(conn.out_vpi), 16'(conn.out_vci), pt_clp};
    endfunction

    // ---------------------------------------------------------------- cells
    // A cell of a connection, header with random GFC (UNI) and PT, the given CLP
    function pcsys_cell new_cell(pcsys_conn conn, bit clp);
      pcsys_cell item;
      bit [7:0] check;
      item = new();
      item.conn_id = conn.id;
      item.seq = conn.next_seq++;
      item.kind = KindGood;
      item.prio = conn.prio;
      item.clp = clp;
      // PT 0 .. 3: user data cells (PT 4 .. 7 are OAM and resource management)
      item.header = make_header(
          4'($urandom_range(
              0, 15
          )),
          12'(conn.in_vpi),
          16'(conn.in_vci),
          3'($urandom_range(
              0, 3
          )),
          clp
      );
      item.payload[0] = IdMarker;
      item.payload[1] = 8'(conn.src);
      item.payload[2] = 8'(conn.index);
      item.payload[3] = 8'(item.seq >> 24);
      item.payload[4] = 8'(item.seq >> 16);
      item.payload[5] = 8'(item.seq >> 8);
      item.payload[6] = 8'(item.seq);
      check = 8'h00;
      for (int k = 0; k < 7; k++) check ^= item.payload[k];
      item.payload[7] = check;
      for (int k = IdBytes; k < 48; k++) item.payload[k] = 8'($urandom);
      return item;
    endfunction

    // The PHY has handed the cell's start to the input port controller
    function void sent(int port, pcsys_cell item, realtime at);
      item.sent_at = at;
      sent_kind[port][item.kind]++;
      sent_total[port]++;
      if (item.kind == KindGood) begin
        pcsys_conn conn;
        conn = conns[item.conn_id];
        conn.sent++;
        conn.expect_q.push_back(item);
      end
    endfunction

    // A correctable cell that the controller corrects is then a good cell of its connection
    function void expect_corrected(pcsys_cell item);
      pcsys_conn conn;
      conn = conns[item.conn_id];
      conn.sent++;
      conn.expect_q.push_back(item);
    endfunction

    // A cell the output PHY at port took, its start of cell at time at
    function void received(int port, bit [7:0] bytes[53], realtime at);
      bit [31:0] header;
      bit [7:0] check;
      int src;
      int index;
      int seq;
      int found;
      pcsys_conn conn;
      pcsys_cell item;
      received_at[port]++;
      header = {bytes[0], bytes[1], bytes[2], bytes[3]};
      if (bytes[4] != atm_hec(header)) begin
        error($sformatf(
              "port %0d: HEC %h of header %h, expected %h", port, bytes[4], header, atm_hec(header)
              ));
      end
      check = 8'h00;
      for (int k = 0; k < 7; k++) check ^= bytes[5+k];
      if (bytes[5] != IdMarker || check != bytes[12]) begin
        error($sformatf(
              "port %0d: a cell that no PHY sent (header %h, payload %h %h %h %h)",
              port,
              header,
              bytes[5],
              bytes[6],
              bytes[7],
              bytes[8]
              ));
        return;
      end
      src   = int'(bytes[6]);
      index = int'(bytes[7]);
      seq   = {bytes[8], bytes[9], bytes[10], bytes[11]};
      if (!conn_by_key.exists(src * 256 + index)) begin
        error($sformatf("port %0d: cell of unknown connection %0d.%0d", port, src, index));
        return;
      end
      conn  = conn_by_key[src*256+index];
      found = -1;
      foreach (conn.expect_q[n]) begin
        if (conn.expect_q[n].seq == seq) begin
          found = n;
          break;
        end
      end
      if (found < 0) begin
        error($sformatf(
              "port %0d: connection %0d.%0d cell %0d duplicated, out of order or never sent",
              port,
              src,
              index,
              seq
              ));
        return;
      end
      item = conn.expect_q[found];
      // every cell before it in the connection's order is lost: the order is kept
      for (int n = 0; n < found; n++) lose(conn, conn.expect_q[n]);
      for (int n = 0; n <= found; n++) void'(conn.expect_q.pop_front());
      if (port != conn.dest)
        error($sformatf(
              "connection %0d.%0d cell %0d at port %0d, its destination is %0d",
              src,
              index,
              seq,
              port,
              conn.dest
              ));
      if (header != translated(conn, item.header[31:28], item.header[3:0]))
        error($sformatf(
              "connection %0d.%0d cell %0d: header %h, expected %h (sent %h)",
              src,
              index,
              seq,
              header,
              translated(
                  conn, item.header[31:28], item.header[3:0]
              ),
              item.header
              ));
      for (int k = 0; k < 48; k++) begin
        if (bytes[5+k] != item.payload[k]) begin
          error($sformatf(
                "connection %0d.%0d cell %0d: payload byte %0d is %h, sent %h",
                src,
                index,
                seq,
                k,
                bytes[5+k],
                item.payload[k]
                ));
          break;
        end
      end
      conn.delivered++;
      delivered_from[conn.src]++;
      delivered_at[port]++;
      latency_ns[item.prio].add(longint'((at - item.sent_at) / 1ns));
      delivered_log.push_back('{port, item.prio, item.sent_at, at});
      latency_port_ns[port][item.prio].add(longint'((at - item.sent_at) / 1ns));
    endfunction

    function void lose(pcsys_conn conn, pcsys_cell item);
      conn.lost++;
      if (item.clp) conn.lost_clp++;
      lost_from[conn.src]++;
      lost_prio_from[conn.src][item.prio]++;
    endfunction

    // End of the run: every cell still expected is lost
    function void finalize();
      foreach (conns[c]) begin
        foreach (conns[c].expect_q[n]) lose(conns[c], conns[c].expect_q[n]);
        conns[c].expect_q.delete();
      end
    endfunction

    function int total(int counts[]);
      int sum;
      sum = 0;
      foreach (counts[p]) sum += counts[p];
      return sum;
    endfunction
  endclass

endpackage
