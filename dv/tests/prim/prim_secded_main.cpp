#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vprim_secded_tb.h"
#include "verilated.h"
#include "../../tb/prs_coverage.h"

using Bits = std::vector<uint8_t>;

namespace {

template <typename T>
void put(T& port, const Bits& bits) {
  uint64_t value = 0;
  for (size_t i = 0; i < bits.size(); i++) value |= uint64_t(bits[i]) << i;
  port = static_cast<T>(value);
}

template <std::size_t N>
void put(VlWide<N>& port, const Bits& bits) {
  for (std::size_t word = 0; word < N; word++) port[word] = 0;
  for (size_t i = 0; i < bits.size(); i++)
    if (bits[i]) port[i / 32] |= 1u << (i % 32);
}

template <typename T>
Bits get(const T& port, int width) {
  Bits bits(width);
  for (int i = 0; i < width; i++) bits[i] = (uint64_t(port) >> i) & 1;
  return bits;
}

template <std::size_t N>
Bits get(const VlWide<N>& port, int width) {
  Bits bits(width);
  for (int i = 0; i < width; i++) bits[i] = (port[i / 32] >> (i % 32)) & 1;
  return bits;
}

// Hsiao code from its definition: data column i is the i-th check-bit
// pattern of odd weight three or more, taken by weight and then by value,
// and check bit j has the unit column j. The code word is {check, data}.
struct Reference {
  int data_w;
  int check_w;
  std::vector<uint32_t> columns;

  explicit Reference(int width) : data_w(width), check_w(1) {
    while ((1 << (check_w - 1)) - check_w < data_w) check_w++;
    for (int weight = 3; weight <= check_w; weight += 2) {
      // next value with the same number of ones (Gosper)
      uint32_t value = (1u << weight) - 1;
      while (value < (1u << check_w) && int(columns.size()) < data_w) {
        columns.push_back(value);
        uint32_t lowest = value & (~value + 1);
        uint32_t ripple = value + lowest;
        value = (((ripple ^ value) >> 2) / lowest) | ripple;
      }
    }
  }

  int code_w() const { return data_w + check_w; }

  Bits encode(const Bits& data) const {
    uint32_t check = 0;
    for (int i = 0; i < data_w; i++)
      if (data[i]) check ^= columns[i];
    Bits code(data);
    for (int j = 0; j < check_w; j++) code.push_back((check >> j) & 1);
    return code;
  }

  uint32_t syndrome(const Bits& code) const {
    uint32_t value = 0;
    for (int i = 0; i < data_w; i++)
      if (code[i]) value ^= columns[i];
    for (int j = 0; j < check_w; j++)
      if (code[data_w + j]) value ^= 1u << j;
    return value;
  }

  // expected decoder outputs for any received word
  void decode(const Bits& code, Bits& data, bool& corrected, bool& uncorrectable) const {
    uint32_t value = syndrome(code);
    data.assign(code.begin(), code.begin() + data_w);
    corrected = false;
    uncorrectable = false;
    if (value == 0) return;
    if (__builtin_popcount(value) == 1) {
      corrected = true;
      return;
    }
    for (int i = 0; i < data_w; i++) {
      if (columns[i] == value) {
        data[i] ^= 1;
        corrected = true;
        return;
      }
    }
    uncorrectable = true;
  }
};

struct Port {
  int width;
  std::function<void(const Bits&)> set_data;
  std::function<Bits()> get_code;
  std::function<void(const Bits&)> set_code;
  std::function<Bits()> get_data;
  std::function<bool()> get_corr;
  std::function<bool()> get_uncorr;
};

}  // namespace

#define PRIM_PORT(W)                                                      \
  Port{W,                                                                 \
       [&](const Bits& b) { put(top->enc_data_##W, b); },                 \
       [&]() { return get(top->enc_code_##W, Reference(W).code_w()); },   \
       [&](const Bits& b) { put(top->dec_code_##W, b); },                 \
       [&]() { return get(top->dec_data_##W, W); },                       \
       [&]() { return bool(top->dec_corr_##W); },                         \
       [&]() { return bool(top->dec_uncorr_##W); }}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vprim_secded_tb>(context.get());

  std::vector<Port> ports = {PRIM_PORT(8),  PRIM_PORT(16), PRIM_PORT(32),
                             PRIM_PORT(54), PRIM_PORT(64), PRIM_PORT(256)};

  std::mt19937_64 random(20261220);
  long checks = 0;
  long failed = 0;
  auto check = [&](bool ok, const char* what, int width, int a, int b) {
    checks++;
    if (!ok) {
      failed++;
      if (failed <= 20) std::printf("FAIL width %d %s (bits %d %d)\n", width, what, a, b);
    }
  };

  for (Port& port : ports) {
    Reference reference(port.width);
    int code_w = reference.code_w();
    check(int(reference.columns.size()) == port.width, "reference column count", port.width, 0, 0);
    int words = port.width > 64 ? 3 : 8;

    for (int word = 0; word < words; word++) {
      Bits data(port.width);
      for (int i = 0; i < port.width; i++) {
        if (word == 0) data[i] = 0;
        else if (word == 1) data[i] = 1;
        else if (word == 2) data[i] = i & 1;
        else data[i] = random() & 1;
      }

      // encode
      port.set_data(data);
      top->eval();
      Bits code = reference.encode(data);
      check(port.get_code() == code, "encode", port.width, -1, -1);

      // clean word
      port.set_code(code);
      top->eval();
      check(port.get_data() == data && !port.get_corr() && !port.get_uncorr(), "clean decode",
            port.width, -1, -1);

      // every single-bit flip is corrected
      for (int a = 0; a < code_w; a++) {
        Bits received(code);
        received[a] ^= 1;
        Bits expected;
        bool corrected, uncorrectable;
        reference.decode(received, expected, corrected, uncorrectable);
        port.set_code(received);
        top->eval();
        check(expected == data && corrected && !uncorrectable, "reference single", port.width, a, -1);
        check(port.get_data() == data && port.get_corr() && !port.get_uncorr(), "single flip",
              port.width, a, -1);
      }

      // every double-bit flip is detected and never corrected
      for (int a = 0; a < code_w; a++) {
        for (int b = a + 1; b < code_w; b++) {
          Bits received(code);
          received[a] ^= 1;
          received[b] ^= 1;
          port.set_code(received);
          top->eval();
          check(!port.get_corr() && port.get_uncorr(), "double flip", port.width, a, b);
        }
      }

      // triple flips sampled: the decoder follows the code's syndrome rule
      for (int sample = 0; sample < 200; sample++) {
        Bits received(code);
        int a = random() % code_w, b = random() % code_w, c = random() % code_w;
        if (a == b || b == c || a == c) continue;
        received[a] ^= 1;
        received[b] ^= 1;
        received[c] ^= 1;
        Bits expected;
        bool corrected, uncorrectable;
        reference.decode(received, expected, corrected, uncorrectable);
        port.set_code(received);
        top->eval();
        check(port.get_data() == expected && port.get_corr() == corrected &&
                  port.get_uncorr() == uncorrectable,
              "triple flip against reference", port.width, a, b);
      }
    }
  }

  top->final();
  prs_tb::write_coverage(context.get());
  std::printf("prim_secded: %ld checks, %ld failed\n", checks, failed);
  return failed == 0 && checks > 0 ? 0 : 1;
}
