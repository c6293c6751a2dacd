class gdk_tb_cover;

  static int unsigned hits[string];

  static function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function void report();
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

endclass
