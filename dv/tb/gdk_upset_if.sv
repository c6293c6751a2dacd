interface gdk_upset_if;
  logic        request = 1'b0;  // rises once per upset
  int unsigned target;
  int unsigned bit_index;
  int unsigned copy_index;  // bank of a buffer entry
  int unsigned entry_row;
  int unsigned register_index;  // weight or bias of the autoencoder set
  int unsigned done = 0;
endinterface
