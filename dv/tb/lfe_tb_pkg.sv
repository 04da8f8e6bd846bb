package lfe_tb_pkg;

  typedef bit [63:0] addr_t;
  typedef bit [63:0] word_t;
  typedef bit [511:0] line_t;  // byte k of the line at bits [8k +: 8]

  class lfe_tb_mem;

    word_t words[addr_t];  // keyed by address bits 63:3

    // Physical ranges that exist as memory. A PTE read or a fill outside them is an access
    // error. The default is Spike's main memory (2 GiB at 0x8000_0000), and every 4 KB page
    // that load_image fills outside it is added, so that an image of the boot ROM is fetched.
    addr_t region_base[$];
    addr_t region_size[$];

    function new();
      region_base.push_back(64'h8000_0000);
      region_size.push_back(64'h8000_0000);
    endfunction

    // REGIONS
    function void clear_regions();
      region_base.delete();
      region_size.delete();
    endfunction

    function void add_region(addr_t base, addr_t size);
      region_base.push_back(base);
      region_size.push_back(size);
    endfunction

    function bit contains(addr_t addr);
      foreach (region_base[i]) begin
        if (addr >= region_base[i] && addr - region_base[i] < region_size[i]) return 1;
      end
      return 0;
    endfunction

    // IMAGE
    function void load_image(string file);
      int    fd;
      int    line_number;
      int    fields;
      string text;
      addr_t addr;
      word_t data;

      fd = $fopen(file, "r");
      if (fd == 0) $fatal(1, "lfe_tb_mem: cannot open %s", file);
      line_number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        line_number++;
        if (is_blank(text)) continue;
        fields = $sscanf(text, "%h %h", addr, data);
        if (fields != 2)
          $fatal(1, "lfe_tb_mem: %s:%0d: not ADDR DATA: %s", file, line_number, text);
        if (addr[2:0] != 3'd0)
          $fatal(1, "lfe_tb_mem: %s:%0d: unaligned %h", file, line_number, addr);
        words[addr>>3] = data;
        if (!contains(addr)) add_region({addr[63:12], 12'h000}, 64'h1000);
      end
      $fclose(fd);
    endfunction

    static function bit is_blank(string text);
      for (int i = 0; i < text.len(); i++) begin
        if (!(text[i] inside {" ", "\t", "\n", "\r"})) return 0;
      end
      return 1;
    endfunction

    // WORD ACCESS
    function bit has_word(addr_t addr);
      return words.exists(addr >> 3);
    endfunction

    function word_t read64(addr_t addr);
      if (addr[2:0] != 3'd0) return read_bytes(addr, 8);
      if (words.exists(addr >> 3)) return words[addr>>3];
      return '0;
    endfunction

    function void write64(addr_t addr, word_t data);
      if (addr[2:0] != 3'd0) write_bytes(addr, data, 8);
      else words[addr>>3] = data;
    endfunction

    // BYTE ACCESS
    // Byte k of data goes to addr + k, for nbytes from 1 to 8.
    function void write_bytes(addr_t addr, word_t data, int nbytes);
      if (nbytes < 1 || nbytes > 8) $fatal(1, "lfe_tb_mem: write_bytes of %0d bytes", nbytes);
      for (int k = 0; k < nbytes; k++) put_byte(addr + addr_t'(k), data[8*k+:8]);
    endfunction

    function word_t read_bytes(addr_t addr, int nbytes);
      word_t data = '0;
      if (nbytes < 1 || nbytes > 8) $fatal(1, "lfe_tb_mem: read_bytes of %0d bytes", nbytes);
      for (int k = 0; k < nbytes; k++) data[8*k+:8] = get_byte(addr + addr_t'(k));
      return data;
    endfunction

    function byte unsigned get_byte(addr_t addr);
      word_t word = words.exists(addr >> 3) ? words[addr>>3] : '0;
      return word[8*addr[2:0]+:8];
    endfunction

    function void put_byte(addr_t addr, byte unsigned value);
      word_t word = words.exists(addr >> 3) ? words[addr>>3] : '0;
      word[8*addr[2:0]+:8] = value;
      words[addr>>3] = word;
    endfunction

    // LINE ACCESS
    function line_t read_line(addr_t addr);
      line_t line;
      addr_t base = {addr[63:6], 6'd0};
      for (int k = 0; k < 8; k++) line[64*k+:64] = read64(base + addr_t'(8 * k));
      return line;
    endfunction

  endclass

  // Each part of the testbench draws from its own stream. Verilator serves every $urandom of
  // the modules from one stream, so a build that evaluates the parts in another order (the
  // coverage build, for one) would hand each part other numbers and run other stimulus.
  class lfe_tb_random;

    local bit [63:0] state;

    function new(int unsigned seed, int unsigned part);
      state = {32'(part), 32'(seed)};
    endfunction

    // splitmix64
    function bit [31:0] next();
      bit [63:0] mixed;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      mixed = (state ^ (state >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
      mixed = mixed ^ (mixed >> 31);
      return mixed[63:32];
    endfunction

    // bounds as in $urandom_range
    function int unsigned range(int unsigned high, int unsigned low = 0);
      int unsigned span;
      if (high < low) begin
        span = high;
        high = low;
        low  = span;
      end
      span = high - low + 1;
      if (span == 0) return next();
      return low + next() % span;
    endfunction

  endclass

endpackage
