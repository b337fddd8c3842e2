// SECDED bench: every single-bit error and random double-bit errors on the
// 64-bit lane code, and every single and double error on every pointer value,
// against the reference encoder in secded_ref.h
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "Vmcq_secded_tb.h"
#include "secded_ref.h"
#include "verilated.h"

namespace {

constexpr int kLaneWords = 4000;
constexpr int kLaneDoubles = 64;

uint64_t fnv1a(const std::string& text) {
    uint64_t hash = 0xcbf29ce484222325ULL;
    for (unsigned char c : text) {
        hash ^= c;
        hash *= 0x100000001b3ULL;
    }
    return hash;
}

std::vector<bool> to_bits(uint64_t value, int width) {
    std::vector<bool> bits(width);
    for (int b = 0; b < width; b++) bits[b] = (value >> b) & 1;
    return bits;
}

std::vector<bool> wide_to_bits(const VlWide<3>& value, int width) {
    std::vector<bool> bits(width);
    for (int b = 0; b < width; b++) bits[b] = (value[b / 32] >> (b % 32)) & 1;
    return bits;
}

void set_wide_bit(VlWide<3>& value, int bit) {
    for (int w = 0; w < 3; w++) value[w] = 0;
    if (bit >= 0) value[bit / 32] |= 1u << (bit % 32);
}

struct Bench {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vmcq_secded_tb> top;
    SecdedRef lane_ref{64};
    SecdedRef ptr_ref{10};
    long checks = 0;
    long errors = 0;

    void fail(const char* what, uint64_t data, int bit_a, int bit_b) {
        if (errors < 20) {
            std::printf("ERROR %s data=%016llx flips=%d,%d\n", what,
                        static_cast<unsigned long long>(data), bit_a, bit_b);
        }
        errors++;
    }

    // Flip bits bit_a and bit_b of the lane code (-1 for none)
    void check_lane(uint64_t data, int bit_a, int bit_b) {
        top->lane_data = data;
        set_wide_bit(top->lane_flip, bit_a);
        if (bit_b >= 0) top->lane_flip[bit_b / 32] |= 1u << (bit_b % 32);
        top->eval();
        checks++;

        // The code does not depend on the flip mask, so compare it once per word
        if (bit_a < 0 && wide_to_bits(top->lane_code, lane_ref.code_w) != lane_ref.encode(to_bits(data, 64))) {
            fail("lane code differs from reference", data, bit_a, bit_b);
        }
        const int flips = (bit_a >= 0) + (bit_b >= 0);
        const bool expect_single = flips == 1;
        const bool expect_double = flips == 2;
        if (top->lane_single_err != expect_single || top->lane_double_err != expect_double) {
            fail("lane error flags", data, bit_a, bit_b);
        }
        if (flips < 2 && top->lane_decoded != data) fail("lane data not corrected", data, bit_a, bit_b);
    }

    void check_ptr(uint32_t data, int bit_a, int bit_b) {
        top->ptr_data = data;
        top->ptr_flip = (bit_a >= 0 ? 1u << bit_a : 0) | (bit_b >= 0 ? 1u << bit_b : 0);
        top->eval();
        checks++;

        if (bit_a < 0 && to_bits(top->ptr_code, ptr_ref.code_w) != ptr_ref.encode(to_bits(data, 10))) {
            fail("pointer code differs from reference", data, bit_a, bit_b);
        }
        const int flips = (bit_a >= 0) + (bit_b >= 0);
        if (top->ptr_single_err != (flips == 1) || top->ptr_double_err != (flips == 2)) {
            fail("pointer error flags", data, bit_a, bit_b);
        }
        if (flips < 2 && top->ptr_decoded != data) fail("pointer not corrected", data, bit_a, bit_b);
    }
};

}  // namespace

int main(int argc, char** argv) {
    Bench bench;
    bench.context = std::make_unique<VerilatedContext>();
    bench.context->commandArgs(argc, argv);
    bench.top = std::make_unique<Vmcq_secded_tb>(bench.context.get());

    std::string seed_name = "secded_default";
    const char* seed_arg = bench.context->commandArgsPlusMatch("seed=");
    if (seed_arg && std::strlen(seed_arg) > 6) seed_name = seed_arg + 6;
    std::mt19937_64 random(fnv1a(seed_name));
    std::printf("seed %s\n", seed_name.c_str());

    if (bench.lane_ref.code_w != 72 || bench.ptr_ref.code_w != 15) {
        std::printf("ERROR reference code widths %d and %d\n", bench.lane_ref.code_w,
                    bench.ptr_ref.code_w);
        bench.errors++;
    }

    // Pointer code: every value, every single and double error
    const int ptr_code_w = bench.ptr_ref.code_w;
    for (uint32_t data = 0; data < 1024; data++) {
        bench.check_ptr(data, -1, -1);
        for (int a = 0; a < ptr_code_w; a++) {
            bench.check_ptr(data, a, -1);
            for (int b = a + 1; b < ptr_code_w; b++) bench.check_ptr(data, a, b);
        }
    }

    // Lane code: corner words and random words, every single error and
    // random double errors
    const int lane_code_w = bench.lane_ref.code_w;
    std::vector<uint64_t> words = {0, ~0ULL, 0x5555555555555555ULL, 0xaaaaaaaaaaaaaaaaULL};
    for (int b = 0; b < 64; b++) words.push_back(1ULL << b);
    while (static_cast<int>(words.size()) < kLaneWords) words.push_back(random());

    std::uniform_int_distribution<int> pick_bit(0, lane_code_w - 1);
    for (uint64_t data : words) {
        bench.check_lane(data, -1, -1);
        for (int a = 0; a < lane_code_w; a++) bench.check_lane(data, a, -1);
        for (int d = 0; d < kLaneDoubles; d++) {
            const int a = pick_bit(random);
            int b = pick_bit(random);
            while (b == a) b = pick_bit(random);
            bench.check_lane(data, a, b);
        }
    }

    bench.top->final();
    std::printf("%ld checks, %ld errors\n", bench.checks, bench.errors);
    if (bench.errors != 0) {
        std::printf("FAIL common_secded\n");
        return 1;
    }
    std::printf("PASS common_secded\n");
    return 0;
}
