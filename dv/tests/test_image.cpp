// ============================================================================
// test_image.cpp : image builder and parser against the reference image
// ============================================================================

#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "brn_image.h"
#include "test_runner.h"

namespace {

using brn::Image;

std::string fixture_path(const std::string& name) {
  std::string folder = "dv/tests/fixtures";
  brn::plusarg_value("fixtures", folder);
  return folder + "/" + name;
}

std::vector<std::string> data_lines(const std::string& name) {
  std::ifstream file(fixture_path(name));
  std::vector<std::string> lines;
  std::string line;
  while (std::getline(file, line)) {
    if (!line.empty() && line[0] != '#') lines.push_back(line);
  }
  return lines;
}

std::vector<uint8_t> reference_bytes() {
  std::vector<uint8_t> bytes;
  for (const std::string& line : data_lines("reference_image.hex")) {
    std::istringstream words(line);
    std::string word;
    while (words >> word) bytes.push_back(static_cast<uint8_t>(std::stoul(word, nullptr, 16)));
  }
  return bytes;
}

// ---- Field access -----------------------------------------------------------

using Getter = std::function<int64_t(const Image&, int)>;

const std::map<std::string, Getter>& getters() {
  static const std::map<std::string, Getter> table = {
      {"VERSION", [](const Image& image, int) { return image.version; }},
      {"INGRESS.THRESH", [](const Image& image, int index) { return image.params.ingress[index].thresh; }},
      {"INGRESS.REARM", [](const Image& image, int index) { return image.params.ingress[index].rearm; }},
      {"INGRESS.BASE_SHIFT", [](const Image& image, int index) { return image.params.ingress[index].base_shift; }},
      {"INGRESS.GAP", [](const Image& image, int index) { return image.params.ingress[index].gap; }},
      {"INGRESS.HOLD", [](const Image& image, int index) { return image.params.ingress[index].hold; }},
      {"SHAPER.RISE", [](const Image& image, int index) { return image.params.shaper[index].rise; }},
      {"SHAPER.FLAT", [](const Image& image, int index) { return image.params.shaper[index].flat; }},
      {"SHAPER.PILEUP_PRE", [](const Image& image, int index) { return image.params.shaper[index].pileup_pre; }},
      {"SHAPER.PZ", [](const Image& image, int index) { return image.params.shaper[index].pz; }},
      {"SHAPER.NORM_GAIN", [](const Image& image, int index) { return image.params.shaper[index].norm_gain; }},
      {"SHAPER.NORM_SHIFT", [](const Image& image, int index) { return image.params.shaper[index].norm_shift; }},
      {"WINDOW", [](const Image& image, int index) { return image.params.window[index]; }},
      {"RULE", [](const Image& image, int index) { return image.params.rule[index]; }},
      {"GAIN.GAIN", [](const Image& image, int index) { return image.params.gain[index]; }},
      {"GAIN.OFFSET", [](const Image& image, int index) { return image.params.offset[index]; }},
      {"THERMO", [](const Image& image, int index) { return image.params.thermo[index]; }},
      {"CLASSIFIER.MARGIN", [](const Image& image, int) { return image.params.margin; }},
      {"CLASSIFIER.ENABLE", [](const Image& image, int) { return image.params.enable ? 1 : 0; }},
      {"PRESCALE", [](const Image& image, int index) { return image.params.prescale[index]; }},
      {"PRESCALE.AMBIGUOUS", [](const Image& image, int) { return image.params.token_bucket; }},
      {"NETWORK.TH0", [](const Image& image, int index) { return image.network[index].th[0]; }},
      {"NETWORK.TH1", [](const Image& image, int index) { return image.network[index].th[1]; }},
      {"NETWORK.TH2", [](const Image& image, int index) { return image.network[index].th[2]; }},
      {"NETWORK.TH3", [](const Image& image, int index) { return image.network[index].th[3]; }},
  };
  return table;
}

// Weight bit i is bit (i mod 8) of byte i / 8 of the row.
bool weights_match(const brn::NetworkRow& row, const std::string& hex) {
  if (hex.size() != 128) return false;
  for (int bit = 0; bit < 512; ++bit) {
    const unsigned byte = std::stoul(hex.substr(2 * (bit / 8), 2), nullptr, 16);
    if (row.weight(bit) != static_cast<bool>((byte >> (bit % 8)) & 1)) return false;
  }
  return true;
}

}  // namespace

// ---- Cases ------------------------------------------------------------------

TEST_CASE(reference_image_good) {
  const std::vector<uint8_t> bytes = reference_bytes();
  REQUIRE(bytes.size() == static_cast<std::size_t>(brn::kImageBytes));
  const brn::ParsedImage parsed = brn::parse_image(bytes.data(), bytes.size());
  CHECK_EQ(parsed.result, brn::kBootGood);
  CHECK_EQ(parsed.bad_region, -1);
}

TEST_CASE(reference_image_fields) {
  const std::vector<uint8_t> bytes = reference_bytes();
  REQUIRE(bytes.size() == static_cast<std::size_t>(brn::kImageBytes));
  const Image image = brn::parse_image(bytes.data(), bytes.size()).image;
  const std::vector<std::string> lines = data_lines("reference_fields.txt");
  REQUIRE(!lines.empty());
  for (const std::string& line : lines) {
    std::istringstream words(line);
    std::string name;
    std::string value;
    int index = 0;
    REQUIRE(static_cast<bool>(words >> name >> index >> value));
    if (name == "NETWORK.WEIGHTS") {
      if (!weights_match(image.network[index], value)) FAIL_CHECK("row " << index << " weights differ");
      continue;
    }
    const auto getter = getters().find(name);
    if (getter == getters().end()) {
      FAIL_CHECK("no field " << name);
      continue;
    }
    const int64_t expected = std::stoll(value);
    const int64_t seen     = getter->second(image, index);
    if (seen != expected) FAIL_CHECK(name << "[" << index << "] is " << seen << ", expected " << expected);
    brn::note_check();
  }
}

TEST_CASE(reference_image_rebuilt) {
  const std::vector<uint8_t> bytes = reference_bytes();
  REQUIRE(bytes.size() == static_cast<std::size_t>(brn::kImageBytes));
  const std::vector<uint8_t> rebuilt = brn::build_image(brn::parse_image(bytes.data(), bytes.size()).image);
  REQUIRE(rebuilt.size() == bytes.size());
  for (std::size_t offset = 0; offset < bytes.size(); ++offset) {
    if (rebuilt[offset] != bytes[offset]) {
      FAIL_CHECK("byte " << offset << " is " << int(rebuilt[offset]) << ", expected " << int(bytes[offset]));
      break;
    }
  }
  CHECK(rebuilt == bytes);
}

// One flipped byte a region, then the header faults in the order the boot checks them.
TEST_CASE(reference_image_faults) {
  const std::vector<uint8_t> bytes = reference_bytes();
  REQUIRE(bytes.size() == static_cast<std::size_t>(brn::kImageBytes));
  for (int region = 0; region < brn::kNumRegions; ++region) {
    const int offset = region == 0 ? brn::kParamOffset
                                   : brn::kNetOffset + (region - 1) * brn::kRegionRows * brn::kRowBytes + 5;
    std::vector<uint8_t> copy = bytes;
    copy[offset] ^= 0x04;
    const brn::ParsedImage parsed = brn::parse_image(copy.data(), copy.size());
    CHECK_EQ(parsed.result, brn::kBootBadCrc);
    CHECK_EQ(parsed.bad_region, region);
  }

  struct Fault {
    int             offset;
    uint8_t         mask;
    brn::BootResult result;
  };
  const Fault faults[] = {
      {0, 0x01, brn::kBootBadHeader},
      {5, 0x01, brn::kBootBadHeader},
      {9, 0x01, brn::kBootBadLength},
      {brn::kRegionTableOffset + 4 * 7, 0x20, brn::kBootBadCrc},
      {brn::kImageCrcOffset + 3, 0x80, brn::kBootBadCrc},
  };
  for (const Fault& fault : faults) {
    std::vector<uint8_t> copy = bytes;
    copy[fault.offset] ^= fault.mask;
    CHECK_EQ(brn::parse_image(copy.data(), copy.size()).result, fault.result);
  }

  // The reserved header word has no check of its own but lies under the image CRC.
  std::vector<uint8_t> reserved = bytes;
  reserved[12] ^= 0xFF;
  CHECK_EQ(brn::parse_image(reserved.data(), reserved.size()).result, brn::kBootBadCrc);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
