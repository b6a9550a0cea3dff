// Every x of one range through lm_sfu as an inverse square root, one a cycle
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vm047_sweep.h"
#include "verilated.h"

int main(int argc, char** argv) {
    // The range is [first, end) of x
    if (argc != 3) {
        std::fprintf(stderr, "usage: %s first end\n", argv[0]);
        return 2;
    }
    const uint64_t first = std::strtoull(argv[1], nullptr, 0);
    const uint64_t end = std::strtoull(argv[2], nullptr, 0);
    if (first >= end || end > (uint64_t{1} << 32)) {
        std::fprintf(stderr, "bad range\n");
        return 2;
    }
    const uint64_t rsqrt = uint64_t{1} << 32;

    auto context = std::make_unique<VerilatedContext>();
    auto top = std::make_unique<Vm047_sweep>(context.get());
    auto cycle = [&]() {
        top->i_clk = 0;
        top->eval();
        top->i_clk = 1;
        top->eval();
    };

    top->i_valid = 0;
    top->i_op = 1;
    top->i_rst_n = 0;
    for (int i = 0; i < 4; i++) cycle();
    top->i_rst_n = 1;
    cycle();

    uint64_t next_in = first;
    uint64_t next_out = first;
    uint64_t halve_y0 = 0;
    uint64_t halve_y1 = 0;
    uint64_t flush_y0 = 0;
    uint64_t flush_y1 = 0;
    uint64_t idle = 0;
    while (next_out < end) {
        // Inputs change after the rising edge and are taken at the next one
        top->i_clk = 0;
        top->eval();
        top->i_valid = next_in < end;
        top->i_x = static_cast<uint32_t>(next_in);
        top->i_clk = 1;
        top->eval();
        if (next_in < end) next_in++;

        if (top->o_wrong_y0 || top->o_wrong_y1) {
            std::printf("the FMA does not take halve() of the watched %s, a few cycles before x 0x%08" PRIx64 "\n",
                        top->o_wrong_y0 ? "y0" : "y1", next_out);
            return 1;
        }
        halve_y0 += top->o_halve_y0;
        halve_y1 += top->o_halve_y1;
        if (top->o_flush_y0 || top->o_flush_y1) {
            if (flush_y0 + flush_y1 < 10)
                std::printf("flush branch taken on %s, a few cycles before the result of x 0x%08" PRIx64 "\n",
                            top->o_flush_y0 ? "y0" : "y1", next_out);
            flush_y0 += top->o_flush_y0;
            flush_y1 += top->o_flush_y1;
        }

        // Every result names the next input in order
        if (!top->o_valid) {
            if (++idle > 100) {
                std::printf("no result for x 0x%08" PRIx64 "\n", next_out);
                return 1;
            }
            continue;
        }
        idle = 0;
        if (top->o_tag != (rsqrt | next_out)) {
            std::printf("result tag 0x%09" PRIx64 " where x 0x%08" PRIx64 " was due\n",
                        static_cast<uint64_t>(top->o_tag), next_out);
            return 1;
        }
        next_out++;
        if ((next_out & 0xfffffff) == 0) {
            std::printf("at x 0x%08" PRIx64 "\n", next_out);
            std::fflush(stdout);
        }
    }

    const uint64_t count = end - first;
    std::printf("x 0x%08" PRIx64 " to 0x%08" PRIx64 ": %" PRIu64 " results, halve() used %" PRIu64 " times on y0 and %" PRIu64
                " on y1, flush branch taken %" PRIu64 " times on y0 and %" PRIu64 " on y1\n",
                first, end - 1, count, halve_y0, halve_y1, flush_y0, flush_y1);
    top->final();
    return (halve_y0 == count && halve_y1 == count && flush_y0 + flush_y1 == 0) ? 0 : 1;
}
