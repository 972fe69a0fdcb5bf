#ifndef DGS_SCENE_H
#define DGS_SCENE_H

#include <cstdint>
#include <memory>
#include <vector>

#include "dgs_model.h"

namespace dgs {

// Register values a job sees after the scene's writes, on top of reset values.
RegMap scene_registers(const Scene& scene);

// Byte reader over the scene's preloaded regions, other bytes read as zero
class SceneMemory {
 public:
  explicit SceneMemory(const Scene& scene);
  uint8_t read(uint64_t addr) const;
  ReadFn reader() const;

 private:
  std::shared_ptr<std::vector<uint8_t>> bytes_;
};

// Binary16 of a double with subnormals kept, used to write records.
uint16_t fp16_from_double(double v);

}  // namespace dgs

#endif
