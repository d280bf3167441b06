// CRC-32 beat step against zlib

#include <zlib.h>

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vpl_crc32_64.h"
#include "verilated.h"

namespace {

constexpr uint32_t kCrcInit = 0xFFFFFFFFu;
constexpr int kRandomMessages = 20000;
constexpr int kMaxBeats = 8;
constexpr unsigned kSeed = 3;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vpl_crc32_64> dut;
  int reported = 0;

  // Run a message through the design beat by beat, byte 0 of a beat in bits 7:0
  uint32_t design_crc(const std::vector<uint64_t>& beats) {
    uint32_t crc = kCrcInit;
    for (uint64_t beat : beats) {
      dut->crc_in = crc;
      dut->data = beat;
      dut->eval();
      crc = dut->crc_out;
    }
    return ~crc;
  }

  static uint32_t zlib_crc(const std::vector<uint64_t>& beats) {
    std::vector<unsigned char> bytes;
    for (uint64_t beat : beats) {
      for (int k = 0; k < 8; ++k) bytes.push_back(static_cast<unsigned char>(beat >> (8 * k)));
    }
    uLong crc = crc32(0L, Z_NULL, 0);
    return static_cast<uint32_t>(crc32(crc, bytes.data(), static_cast<uInt>(bytes.size())));
  }

  // Return true when the design agrees with zlib
  bool check(const char* name, const std::vector<uint64_t>& beats) {
    uint32_t expected = zlib_crc(beats);
    uint32_t actual = design_crc(beats);
    if (expected == actual) return true;
    if (reported++ < 5) {
      std::printf("pl_crc32_64 %s: %zu beats, first %016llx: design %08x, zlib %08x\n", name,
                  beats.size(), static_cast<unsigned long long>(beats[0]), actual, expected);
    }
    return false;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.dut = std::make_unique<Vpl_crc32_64>(bench.context.get());
  std::mt19937_64 random(kSeed);
  int passed = 0;
  int failed = 0;

  auto finish_case = [&](const char* name, int messages, int mismatches) {
    if (mismatches == 0) {
      ++passed;
      std::printf("pl_crc32_64 %s: passed (%d messages)\n", name, messages);
    } else {
      ++failed;
      std::printf("pl_crc32_64 %s: FAILED, %d of %d messages differ\n", name, mismatches, messages);
    }
    std::fflush(stdout);
  };

  // Constant beats
  {
    int mismatches = 0;
    int messages = 0;
    for (int beats = 1; beats <= kMaxBeats; ++beats) {
      for (uint64_t fill : {0x0ull, ~0x0ull, 0x0123456789ABCDEFull}) {
        ++messages;
        if (!bench.check("constant", std::vector<uint64_t>(beats, fill))) ++mismatches;
      }
    }
    finish_case("constant beats", messages, mismatches);
  }

  // One set bit at every position of one and two beats
  {
    int mismatches = 0;
    int messages = 0;
    for (int bit = 0; bit < 64; ++bit) {
      ++messages;
      if (!bench.check("single bit", {1ull << bit})) ++mismatches;
      ++messages;
      if (!bench.check("single bit", {0, 1ull << bit})) ++mismatches;
    }
    finish_case("single bits", messages, mismatches);
  }

  // Random messages of 1 to 8 beats
  {
    int mismatches = 0;
    std::uniform_int_distribution<int> length(1, kMaxBeats);
    for (int message = 0; message < kRandomMessages; ++message) {
      std::vector<uint64_t> beats(length(random));
      for (auto& beat : beats) beat = random();
      if (!bench.check("random", beats)) ++mismatches;
      if ((message + 1) % 5000 == 0) {
        std::printf("pl_crc32_64 random: %d messages checked\n", message + 1);
        std::fflush(stdout);
      }
    }
    finish_case("random messages", kRandomMessages, mismatches);
  }

  // One beat from a random running CRC, as zlib continues a message
  {
    int mismatches = 0;
    int messages = 0;
    for (int trial = 0; trial < 4096; ++trial) {
      uint32_t running = static_cast<uint32_t>(random());
      uint64_t beat = random();
      unsigned char bytes[8];
      for (int k = 0; k < 8; ++k) bytes[k] = static_cast<unsigned char>(beat >> (8 * k));
      uint32_t expected = static_cast<uint32_t>(crc32(running, bytes, 8));
      bench.dut->crc_in = ~running;
      bench.dut->data = beat;
      bench.dut->eval();
      uint32_t actual = ~static_cast<uint32_t>(bench.dut->crc_out);
      ++messages;
      if (actual != expected) {
        if (bench.reported++ < 5) {
          std::printf("pl_crc32_64 continuation: from %08x beat %016llx: design %08x, zlib %08x\n",
                      running, static_cast<unsigned long long>(beat), actual, expected);
        }
        ++mismatches;
      }
    }
    finish_case("random start state", messages, mismatches);
  }

  bench.dut->final();
  std::printf("pl_crc32_64: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
