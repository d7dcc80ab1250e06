// Scheduler testbench helpers

package sched_tb_pkg;

  import bsp_pkg::*;

  // How the translation stub maps a function's addresses
  typedef enum int {
    MAP_4K,
    MAP_2M,
    MAP_1G,
    MAP_BYPASS
  } map_e;

  // One request the scheduler should send for a descriptor
  typedef struct {
    int slot;
    host_addr_t pa;
    longint unsigned dev;
    int len;
  } exp_req_t;

  // Translated functions land at (func + 1) * 4 GiB above the IOVA
  function automatic host_addr_t translate(int func, host_addr_t va, map_e mode);
    if (mode == MAP_BYPASS) return va;
    return va + (host_addr_t'(func + 1) << 32);
  endfunction

  function automatic int leaf_shift(map_e mode);
    case (mode)
      MAP_4K:  return 12;
      MAP_2M:  return 21;
      MAP_1G:  return 30;
      default: return 64;
    endcase
  endfunction

  function automatic xlat_leaf_t make_leaf(int func, host_addr_t va, map_e mode, logic epoch);
    xlat_leaf_t leaf;
    host_addr_t base;
    int shift;
    shift = leaf_shift(mode);
    base = (shift >= 64) ? '0 : ((va >> shift) << shift);
    leaf.func = func_t'(func);
    leaf.size = (mode == MAP_4K) ? LEAF_4K : (mode == MAP_2M) ? LEAF_2M
                : (mode == MAP_1G) ? LEAF_1G : LEAF_BYPASS;
    leaf.read = 1'b1;
    leaf.write = 1'b1;
    leaf.epoch = epoch;
    leaf.va_page = base[HostAddrW-1:PageShift];
    leaf.pa_page = translate(func, base, mode) >> PageShift;
    return leaf;
  endfunction

  // Largest request for an MRRS or MPS code
  function automatic int split_of(logic [2:0] code);
    int bytes;
    bytes = 128 << code;
    return (bytes > 512) ? 512 : bytes;
  endfunction

  function automatic int lines_of(host_addr_t addr, int len);
    return (int'(addr[5:0]) + len + 63) / 64;
  endfunction

endpackage
