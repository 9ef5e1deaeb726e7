// ============================================================================
// brn_probe.h : public signal access for upset injection and sampling
// ============================================================================

#ifndef BRN_PROBE_H
#define BRN_PROBE_H

#include <cstdint>
#include <fstream>
#include <regex>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "verilated_vpi.h"

namespace brn {

// Signals come from a list of every signal name of the design, one a line, made at
// build time. The model makes only some of them public. A listed name that the model
// cannot find throws, so that a case never passes without a signal it asked for.
class Probe {
 public:
  bool load_names(const std::string& path) {
    matches_.clear();
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line)) {
      if (!line.empty()) {
        names_.push_back(line);
        listed_.insert(line);
      }
    }
    return !names_.empty();
  }

  // A search of every name takes a noticeable part of a short case, and the memory
  // word lookups repeat their patterns, so the result of each pattern is kept.
  std::vector<std::string> matching(const std::string& pattern) const {
    const auto known = matches_.find(pattern);
    if (known != matches_.end()) return known->second;
    const std::regex expression(pattern);
    std::vector<std::string> result;
    for (const std::string& name : names_) {
      if (std::regex_search(name, expression)) result.push_back(name);
    }
    matches_.emplace(pattern, result);
    return result;
  }

  vpiHandle handle(const std::string& name) const {
    for (const std::string& prefix : {std::string("top."), std::string("TOP."), std::string()}) {
      vpiHandle found = vpi_handle_by_name(const_cast<PLI_BYTE8*>((prefix + name).c_str()), nullptr);
      if (found) return found;
    }
    if (listed_.count(name)) throw std::runtime_error(name + " is a design signal but not public in the model");
    return nullptr;
  }

  int width(vpiHandle signal) const { return vpi_get(vpiSize, valid(signal)); }

  // Bit access on vectors of any width.
  bool get_bit(vpiHandle signal, int bit) const {
    valid(signal);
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
    valid(signal);
    s_vpi_value value{};
    value.format = vpiVectorVal;
    vpi_get_value(signal, &value);
    uint64_t result = value.value.vector[0].aval;
    if (width(signal) > 32) result |= uint64_t{static_cast<uint32_t>(value.value.vector[1].aval)} << 32;
    return result;
  }

  void put(vpiHandle signal, uint64_t data) const {
    valid(signal);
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
  vpiHandle word(vpiHandle array, int index) const { return vpi_handle_by_index(valid(array), index); }
  int depth(vpiHandle array) const { return vpi_get(vpiSize, valid(array)); }

  const std::vector<std::string>& names() const { return names_; }

 private:
  static vpiHandle valid(vpiHandle signal) {
    if (!signal) throw std::invalid_argument("access through a null signal handle");
    return signal;
  }

  std::vector<std::string>        names_;
  std::unordered_set<std::string> listed_;
  mutable std::unordered_map<std::string, std::vector<std::string>> matches_;
};

}  // namespace brn

#endif  // BRN_PROBE_H
