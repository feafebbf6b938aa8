typedef struct {
  int mode;
  int index;
  int src;
  int dst;
  int port;
  int words;
  int instant;
  int delivery;
  int hops;
  int kind;
  int routers;
} tb_msg_t;

// a snapshot of one compiled schedule, taken while the model holds it
class tb_image;
  string   path;
  int      cycle_len;
  tb_msg_t msgs      [NumModes] [  $];
  int      next_mode [NumModes] [256];
  int      entries   [NumTiles];
  int      windows   [NumTiles];

  function new(string path);
    this.path = path;
    cycle_len = ppn_model_cycle_len();
    for (int mode = 0; mode < NumModes; mode++) begin
      for (int index = 0; index < ppn_model_msg_count(mode); index++) begin
        tb_msg_t msg;
        msg.mode = mode;
        msg.index = index;
        msg.src = ppn_model_msg(mode, index, MsgSrc);
        msg.dst = ppn_model_msg(mode, index, MsgDst);
        msg.port = ppn_model_msg(mode, index, MsgPort);
        msg.words = ppn_model_msg(mode, index, MsgWords);
        msg.instant = ppn_model_msg(mode, index, MsgInstant);
        msg.delivery = ppn_model_msg(mode, index, MsgDelivery);
        msg.hops = ppn_model_msg(mode, index, MsgHops);
        msg.kind = ppn_model_msg(mode, index, MsgKind);
        msg.routers = ppn_model_msg(mode, index, MsgRouters);
        msgs[mode].push_back(msg);
      end
      for (int ctx = 0; ctx < 256; ctx++) next_mode[mode][ctx] = ppn_model_next_mode(mode, ctx);
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      entries[tile] = ppn_model_entry_count(tile);
      windows[tile] = ppn_model_window_count(tile);
    end
  endfunction

  // data messages land in the RX buffer named by their port
  static function automatic bit is_buffered(tb_msg_t msg);
    return msg.kind == KindData && msg.port < MsgBufs;
  endfunction

  function automatic bit mode_used(int mode);
    return msgs[mode].size() != 0;
  endfunction

  // RX buffers of a tile that receive a data message in a mode
  function automatic void rx_ports(int mode, int tile, ref int ports[$]);
    ports.delete();
    foreach (msgs[mode][i]) begin
      if (is_buffered(msgs[mode][i]) && msgs[mode][i].dst == tile) begin
        int found[$] = ports.find_first_index(p) with (p == msgs[mode][i].port);
        if (found.size() == 0) ports.push_back(msgs[mode][i].port);
      end
    end
  endfunction
endclass
