// Port trace for the gate-level replay
#include "port_trace.h"

namespace {

void put(std::FILE *file, uint64_t value, int bits) {
  std::fprintf(file, " %0*llx", (bits + 3) / 4, static_cast<unsigned long long>(value));
}

template <std::size_t Words>
void put(std::FILE *file, const VlWide<Words> &value, int bits) {
  int words = (bits + 31) / 32;
  std::fputc(' ', file);
  for (int i = words - 1; i >= 0; --i) std::fprintf(file, "%08x", value[static_cast<std::size_t>(i)]);
}

}  // namespace

PortTrace::PortTrace(const std::string &path) : file_(std::fopen(path.c_str(), "w")) {}

PortTrace::~PortTrace() {
  if (file_) std::fclose(file_);
}

void PortTrace::sample(Vlm_top &top) {
  if (!file_) return;
  std::FILE *f = file_;
  std::fputc('i', f);

  // APB, reset
  put(f, top.i_rst_n, 1);
  put(f, top.i_psel, 1);
  put(f, top.i_penable, 1);
  put(f, top.i_pwrite, 1);
  put(f, top.i_paddr, 12);
  put(f, top.i_pwdata, 32);
  put(f, top.i_pstrb, 4);
  put(f, top.i_pprot, 3);

  // AXI responses
  put(f, top.i_axi_awready, 1);
  put(f, top.i_axi_wready, 1);
  put(f, top.i_axi_bvalid, 1);
  put(f, top.i_axi_bid, 4);
  put(f, top.i_axi_bresp, 2);
  put(f, top.i_axi_arready, 1);
  put(f, top.i_axi_rvalid, 1);
  put(f, top.i_axi_rid, 4);
  put(f, top.i_axi_rdata, 256);
  put(f, top.i_axi_rresp, 2);
  put(f, top.i_axi_rlast, 1);

  // Streams in, output ready
  put(f, top.i_sant_tvalid, 1);
  put(f, top.i_sant_tdata, 1024);
  put(f, top.i_sant_tlast, 1);
  put(f, top.i_sant_tuser, 16);
  put(f, top.i_slyr_tvalid, 1);
  put(f, top.i_slyr_tdata, 512);
  put(f, top.i_slyr_tlast, 1);
  put(f, top.i_slyr_tuser, 16);
  put(f, top.i_mant_tready, 1);
  put(f, top.i_mlyr_tready, 1);

  std::fputs(" o", f);

  // APB
  put(f, top.o_prdata, 32);
  put(f, top.o_pready, 1);
  put(f, top.o_pslverr, 1);

  // AXI write
  put(f, top.o_axi_awvalid, 1);
  put(f, top.o_axi_awid, 4);
  put(f, top.o_axi_awaddr, 40);
  put(f, top.o_axi_awlen, 8);
  put(f, top.o_axi_awsize, 3);
  put(f, top.o_axi_awburst, 2);
  put(f, top.o_axi_awlock, 1);
  put(f, top.o_axi_awcache, 4);
  put(f, top.o_axi_awprot, 3);
  put(f, top.o_axi_awqos, 4);
  put(f, top.o_axi_wvalid, 1);
  put(f, top.o_axi_wdata, 256);
  put(f, top.o_axi_wstrb, 32);
  put(f, top.o_axi_wlast, 1);
  put(f, top.o_axi_bready, 1);

  // AXI read
  put(f, top.o_axi_arvalid, 1);
  put(f, top.o_axi_arid, 4);
  put(f, top.o_axi_araddr, 40);
  put(f, top.o_axi_arlen, 8);
  put(f, top.o_axi_arsize, 3);
  put(f, top.o_axi_arburst, 2);
  put(f, top.o_axi_arlock, 1);
  put(f, top.o_axi_arcache, 4);
  put(f, top.o_axi_arprot, 3);
  put(f, top.o_axi_arqos, 4);
  put(f, top.o_axi_rready, 1);

  // Streams
  put(f, top.o_sant_tready, 1);
  put(f, top.o_slyr_tready, 1);
  put(f, top.o_mant_tvalid, 1);
  put(f, top.o_mant_tdata, 1024);
  put(f, top.o_mant_tlast, 1);
  put(f, top.o_mant_tuser, 16);
  put(f, top.o_mlyr_tvalid, 1);
  put(f, top.o_mlyr_tdata, 512);
  put(f, top.o_mlyr_tlast, 1);
  put(f, top.o_mlyr_tuser, 16);
  put(f, top.o_irq, 1);
  std::fputc('\n', f);
}
