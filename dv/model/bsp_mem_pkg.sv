// Sparse byte memory

package bsp_mem_pkg;

  typedef longint unsigned addr_t;
  typedef byte unsigned bytes_t[];

  class bsp_mem;
    string name;
    protected byte unsigned bytes[addr_t];

    function new(string label = "mem");
      name = label;
    endfunction

    function void write8(addr_t addr, byte unsigned value);
      bytes[addr] = value;
    endfunction

    // Unwritten bytes read as zero
    function byte unsigned read8(addr_t addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function bit written(addr_t addr);
      return bytes.exists(addr);
    endfunction

    function void write_bytes(addr_t addr, bytes_t data);
      foreach (data[i]) bytes[addr + addr_t'(i)] = data[i];
    endfunction

    function bytes_t read_bytes(addr_t addr, int unsigned count);
      bytes_t data = new[count];
      foreach (data[i]) data[i] = read8(addr + addr_t'(i));
      return data;
    endfunction

    function void write32(addr_t addr, int unsigned value);
      for (int i = 0; i < 4; i++) bytes[addr + addr_t'(i)] = byte'(value >> (8 * i));
    endfunction

    function int unsigned read32(addr_t addr);
      int unsigned value = 0;
      for (int i = 0; i < 4; i++) value |= 32'(read8(addr + addr_t'(i))) << (8 * i);
      return value;
    endfunction

    function void write64(addr_t addr, longint unsigned value);
      for (int i = 0; i < 8; i++) bytes[addr + addr_t'(i)] = byte'(value >> (8 * i));
    endfunction

    function longint unsigned read64(addr_t addr);
      longint unsigned value = 0;
      for (int i = 0; i < 8; i++) value |= 64'(read8(addr + addr_t'(i))) << (8 * i);
      return value;
    endfunction

    // Fill a range with a seeded pattern
    function void fill_random(addr_t addr, int unsigned count, int unsigned seed);
      int unsigned state = seed | 1;
      for (int unsigned i = 0; i < count; i++) begin
        state = state * 1103515245 + 12345;
        bytes[addr + addr_t'(i)] = byte'(state >> 16);
      end
    endfunction

    function void copy_from(bsp_mem other);
      bytes = other.bytes;
    endfunction

    // Visit every written address
    function void addresses(ref addr_t list[$]);
      list.delete();
      foreach (bytes[a]) list.push_back(a);
    endfunction
  endclass

endpackage
