#include "stream_cases.h"

#include <algorithm>
#include <filesystem>
#include <fstream>
#include <sstream>

#include "mtc_regs.h"

namespace {

// Literal bytes depend only on their place in the stream, so every machine builds the same stream
uint8_t pattern_byte(size_t at) { return garbage_byte(at ^ 0x5a5a5a5aULL); }

void put_length(std::vector<uint8_t>& out, unsigned rest) {
  while (rest >= 255) {
    out.push_back(255);
    rest -= 255;
  }
  out.push_back(uint8_t(rest));
}

void put_literals(std::vector<uint8_t>& out, unsigned count) {
  for (unsigned i = 0; i < count; i++) out.push_back(pattern_byte(out.size()));
}

void put_sequence(std::vector<uint8_t>& out, unsigned literals, unsigned offset, unsigned match, bool last) {
  unsigned match_code = last ? 0 : match - 4;
  out.push_back(uint8_t((std::min(literals, 15u) << 4) | std::min(match_code, 15u)));
  if (literals >= 15) put_length(out, literals - 15);
  put_literals(out, literals);
  if (last) return;
  out.push_back(uint8_t(offset));
  out.push_back(uint8_t(offset >> 8));
  if (match_code >= 15) put_length(out, match_code - 15);
}

}  // namespace

unsigned error_code_by_name(const std::string& name) {
  static const std::map<std::string, unsigned> codes = {
      {"ErrCrc", MTC_ERR_CRC},
      {"ErrFmtZeroOffset", MTC_ERR_FMT_ZERO_OFFSET},
      {"ErrFmtOffsetRange", MTC_ERR_FMT_OFFSET_RANGE},
      {"ErrFmtLiteralOver", MTC_ERR_FMT_LITERAL_OVER},
      {"ErrFmtMatchOver", MTC_ERR_FMT_MATCH_OVER},
      {"ErrFmtInputOver", MTC_ERR_FMT_INPUT_OVER},
      {"ErrFmtEndRule", MTC_ERR_FMT_END_RULE},
      {"ErrFmtShort", MTC_ERR_FMT_SHORT},
      {"ErrFarSlverr", MTC_ERR_FAR_SLVERR},
  };
  auto found = codes.find(name);
  return found == codes.end() ? 0 : found->second;
}

StreamCase read_stream_case(const std::string& path) {
  std::ifstream file(path);
  TB_CHECK(file.good(), "cannot open stream case %s", path.c_str());
  StreamCase result;
  result.name = std::filesystem::path(path).stem().string();
  bool ended = false;
  bool raw = false;  // output positions are unknown after raw bytes
  unsigned output = 0;
  std::map<unsigned, std::pair<size_t, bool>> boundaries;  // output position: stream bytes, ends with last
  std::string text;
  for (unsigned number = 1; std::getline(file, text); number++) {
    auto hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream line(text);
    std::string word;
    if (!(line >> word)) continue;
    std::vector<std::string> words;
    for (std::string item; line >> item;) words.push_back(item);
    const char* where = path.c_str();

    // repeat N seq L O M
    unsigned repeat = 1;
    if (word == "repeat") {
      TB_CHECK(words.size() == 5 && words[1] == "seq", "%s:%u: repeat takes a count and a seq", where, number);
      repeat = unsigned(std::strtoul(words[0].c_str(), nullptr, 10));
      TB_CHECK(repeat > 0, "%s:%u: repeat count %s", where, number, words[0].c_str());
      word = "seq";
      words.erase(words.begin(), words.begin() + 2);
    }

    auto want = [&](size_t count) {
      TB_CHECK(words.size() == count, "%s:%u: %s takes %zu values", where, number, word.c_str(), count);
    };
    auto value = [&](size_t index, int base = 10) {
      char* end = nullptr;
      unsigned long parsed = std::strtoul(words[index].c_str(), &end, base);
      TB_CHECK(!words[index].empty() && *end == 0, "%s:%u: '%s' is not a number", where, number,
               words[index].c_str());
      return unsigned(parsed);
    };
    bool builds = word == "seq" || word == "last" || word == "bytes" || word == "fill";
    TB_CHECK(!ended || !builds, "%s:%u: %s after the last sequence", where, number, word.c_str());

    if (word == "code") {
      want(1);
      result.code_name = words[0];
      result.code = error_code_by_name(result.code_name);
      TB_CHECK(result.code, "%s:%u: unknown code %s", where, number, words[0].c_str());
    } else if (word == "seq") {
      want(3);
      TB_CHECK(value(1) < 65536 && value(2) >= 4, "%s:%u: offset %u or match %u out of range", where, number,
               value(1), value(2));
      for (unsigned copy = 0; copy < repeat; copy++) {
        put_sequence(result.stream, value(0), value(1), value(2), false);
        output += value(0) + value(2);
        if (!raw) boundaries[output] = {result.stream.size(), false};
      }
    } else if (word == "last") {
      want(1);
      put_sequence(result.stream, value(0), 0, 0, true);
      output += value(0);
      if (!raw) boundaries[output] = {result.stream.size(), true};
      ended = true;
    } else if (word == "bytes") {
      TB_CHECK(!words.empty(), "%s:%u: bytes without a value", where, number);
      for (size_t i = 0; i < words.size(); i++) {
        TB_CHECK(value(i, 16) < 256, "%s:%u: byte %s", where, number, words[i].c_str());
        result.stream.push_back(uint8_t(value(i, 16)));
      }
      raw = true;
    } else if (word == "fill") {
      want(1);
      put_literals(result.stream, value(0));
      raw = true;
    } else if (word == "good") {
      want(1);
      result.good_bytes = value(0);
    } else if (word == "crc") {
      want(1);
      TB_CHECK(words[0] == "bad", "%s:%u: crc takes only bad", where, number);
      result.bad_crc = true;
    } else if (word == "far_slverr") {
      want(1);
      result.far_slverr_beat = int(value(0));
    } else {
      tb_fail("%s:%u: unknown directive %s", where, number, word.c_str());
    }
  }

  TB_CHECK(result.code, "%s: no code line", path.c_str());
  if (result.good_bytes) {
    auto boundary = boundaries.find(result.good_bytes);
    TB_CHECK(boundary != boundaries.end(), "%s: no sequence ends at good byte %u", path.c_str(), result.good_bytes);
    result.good_stream.assign(result.stream.begin(), result.stream.begin() + long(boundary->second.first));
    // liblz4 wants a few input bytes behind the last match, so 16 literals close the stream
    if (!boundary->second.second) put_sequence(result.good_stream, 16, 0, 0, true);
  }
  TB_CHECK(result.name.compare(0, result.code_name.size(), result.code_name) == 0,
           "%s: the file is not named by its code %s", path.c_str(), result.code_name.c_str());
  TB_CHECK(!result.stream.empty() && result.stream.size() <= kStreamMax, "%s: stream of %zu bytes", path.c_str(),
           result.stream.size());
  return result;
}

std::vector<StreamCase> read_stream_cases(const std::string& folder) {
  std::vector<std::string> paths;
  std::error_code error;
  for (auto& item : std::filesystem::directory_iterator(folder, error))
    if (item.path().extension() == ".stream") paths.push_back(item.path().string());
  TB_CHECK(!error, "cannot list %s: %s", folder.c_str(), error.message().c_str());
  std::sort(paths.begin(), paths.end());
  std::vector<StreamCase> cases;
  for (auto& path : paths) cases.push_back(read_stream_case(path));
  return cases;
}
