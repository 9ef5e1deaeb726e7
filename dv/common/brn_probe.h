// ============================================================================
// brn_probe.h : public signal access for upset injection and sampling
// ============================================================================

#ifndef BRN_PROBE_H
#define BRN_PROBE_H

#include <cstdint>
#include <fstream>
#include <regex>
#include <string>
#include <vector>

#include "verilated_vpi.h"

namespace brn {

// Signals come from a list of the design's public names, one a line, made from the
// generated model headers at build time.
class Probe {
 public:
  bool load_names(const std::string& path) {
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line)) {
      if (!line.empty()) names_.push_back(line);
    }
    return !names_.empty();
  }

  std::vector<std::string> matching(const std::string& pattern) const {
    const std::regex expression(pattern);
    std::vector<std::string> result;
    for (const std::string& name : names_) {
      if (std::regex_search(name, expression)) result.push_back(name);
    }
    return result;
  }

  vpiHandle handle(const std::string& name) const {
    for (const std::string& prefix : {std::string("top."), std::string("TOP."), std::string()}) {
      vpiHandle found = vpi_handle_by_name(const_cast<PLI_BYTE8*>((prefix + name).c_str()), nullptr);
      if (found) return found;
    }
    return nullptr;
  }

  int width(vpiHandle signal) const { return vpi_get(vpiSize, signal); }

  // Bit access on vectors of any width.
  bool get_bit(vpiHandle signal, int bit) const {
    s_vpi_value value{};
    value.format = vpiVectorVal;
    vpi_get_value(signal, &value);
    return (value.value.vector[bit / 32].aval >> (bit % 32)) & 1;
  }

  // Returns whether the bit reads back flipped.
  bool flip_bit(vpiHandle signal, int bit) const {
    const bool before = get_bit(signal, bit);
    s_vpi_value value{};
    value.format = vpiVectorVal;
    vpi_get_value(signal, &value);
    const int words = (width(signal) + 31) / 32;
    std::vector<s_vpi_vecval> copy(value.value.vector, value.value.vector + words);
    copy[bit / 32].aval ^= 1u << (bit % 32);
    s_vpi_value updated{};
    updated.format       = vpiVectorVal;
    updated.value.vector = copy.data();
    vpi_put_value(signal, &updated, nullptr, vpiNoDelay);
    return get_bit(signal, bit) != before;
  }

  uint64_t get(vpiHandle signal) const {
    s_vpi_value value{};
    value.format = vpiVectorVal;
    vpi_get_value(signal, &value);
    uint64_t result = value.value.vector[0].aval;
    if (width(signal) > 32) result |= uint64_t{static_cast<uint32_t>(value.value.vector[1].aval)} << 32;
    return result;
  }

  void put(vpiHandle signal, uint64_t data) const {
    const int words = (width(signal) + 31) / 32;
    std::vector<s_vpi_vecval> vector(static_cast<std::size_t>(words));
    vector[0].aval = static_cast<PLI_INT32>(data);
    if (words > 1) vector[1].aval = static_cast<PLI_INT32>(data >> 32);
    s_vpi_value value{};
    value.format       = vpiVectorVal;
    value.value.vector = vector.data();
    vpi_put_value(signal, &value, nullptr, vpiNoDelay);
  }

  // Word index of an unpacked array.
  vpiHandle word(vpiHandle array, int index) const { return vpi_handle_by_index(array, index); }
  int depth(vpiHandle array) const { return vpi_get(vpiSize, array); }

  const std::vector<std::string>& names() const { return names_; }

 private:
  std::vector<std::string> names_;
};

}  // namespace brn

#endif  // BRN_PROBE_H
