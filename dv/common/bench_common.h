// Plusargs, failures, port fields and the closing line shared by the testbenches
#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

namespace testbench {

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

[[noreturn]] void fail(const std::string& message);

// Fields of port values
uint64_t mask(int bits);
int64_t sign_extend(uint64_t value, int bits);
std::string hex(uint64_t value);

// Fields of up to 64 bits in Verilator's wide ports, word by word
template <typename Wide>
void put_field(Wide& wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned done = 0; done < width;) {
    const unsigned bit = lsb + done;
    const unsigned offset = bit % 32;
    const unsigned take = std::min(32 - offset, width - done);
    const uint32_t field = take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1u);
    const uint32_t part = static_cast<uint32_t>(value >> done) & field;
    uint32_t& word = wide[bit / 32];
    word = (word & ~(field << offset)) | (part << offset);
    done += take;
  }
}

template <typename Wide>
uint64_t get_field(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned done = 0; done < width;) {
    const unsigned bit = lsb + done;
    const unsigned offset = bit % 32;
    const unsigned take = std::min(32 - offset, width - done);
    const uint32_t field = take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1u);
    const uint64_t part = (wide[bit / 32] >> offset) & field;
    value |= part << done;
    done += take;
  }
  return value;
}

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::map<std::string, std::string> plusargs;
  int argc = 0;
  char** argv = nullptr;

  bool has(const std::string& key) const { return plusargs.count(key) != 0; }
  std::string text(const std::string& key) const;
  uint64_t number(const std::string& key, uint64_t fallback) const;
};

// Every +key=value and +key of the command line except Verilator's own
Options parse_options(int argc, char** argv);

template <typename Entry>
auto find_test(const std::vector<Entry>& table, const std::string& name) -> decltype(Entry::run) {
  for (const Entry& entry : table) {
    if (name == entry.name) return entry.run;
  }
  fail("no such test");
}

// Runs the test named by +test= and closes the log with its PASS or FAIL
// line, returning the exit code. With a failure report, the lines of a
// failure message after its first go ahead of the report, so that the FAIL
// line still carries the headline and closes the log.
int run_main(int argc, char** argv, const std::function<void(const Options&)>& run,
             const std::function<void()>& failure_report = nullptr);

}  // namespace testbench
