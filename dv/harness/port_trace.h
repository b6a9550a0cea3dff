// Every port of lm_top, written once a cycle for replay on the netlist
#ifndef LM_PORT_TRACE_H
#define LM_PORT_TRACE_H

#include <cstdio>
#include <string>

#include "bench.h"

// One line per cycle, seen with the inputs of the coming rising edge: the inputs, then the outputs,
// each port in hex in the order of tb_lm_top_gate.sv. A failed test leaves the file cut short.
class PortTrace : public Component {
 public:
  explicit PortTrace(const std::string &path);
  ~PortTrace() override;
  bool ok() const { return file_ != nullptr; }
  void sample(Vlm_top &top) override;
  void drive(Vlm_top &) override {}

 private:
  std::FILE *file_;
};

#endif
