// Write tag reference model
#pragma once

#include <array>
#include <cstdint>

namespace ref_mem_tags {

constexpr int kTags = 37;

// Outstanding-write count and closed flag of every tag
class TagModel {
 public:
  void reset();
  void open(int tag);
  void close(int tag);
  void command(int tag);
  void response(int tag);
  void clear_counts();

  bool readable(int tag) const;
  bool closed(int tag) const { return closed_[tag]; }
  uint32_t count(int tag) const { return count_[tag]; }

 private:
  std::array<uint32_t, kTags> count_{};
  std::array<bool, kTags> closed_{};
};

}  // namespace ref_mem_tags
