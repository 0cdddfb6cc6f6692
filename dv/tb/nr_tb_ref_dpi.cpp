// =============================================================================
// nr_tb_ref_dpi.cpp
// Reference model memory access by 64-bit words
// =============================================================================

extern "C" void nr_ref_mem_set(int engine, long long addr, int value);
extern "C" int nr_ref_mem_get(int engine, long long addr);

// Eight bytes, little-endian, in one call
extern "C" void nr_tb_ref_mem_set64(int engine, long long addr, long long value) {
  for (int i = 0; i < 8; i++) {
    nr_ref_mem_set(engine, addr + i,
                   static_cast<int>((static_cast<unsigned long long>(value) >> (8 * i)) & 0xff));
  }
}

// Bit i is set where byte i of value differs from a tracked byte of the
// model. Bytes the model leaves untracked or marks as either value are skipped.
extern "C" int nr_tb_ref_mem_diff64(int engine, long long addr, long long value, int count) {
  int mask = 0;
  for (int i = 0; i < count && i < 8; i++) {
    int expected = nr_ref_mem_get(engine, addr + i);
    int actual = static_cast<int>((static_cast<unsigned long long>(value) >> (8 * i)) & 0xff);
    if (expected >= 0 && expected != actual) mask |= 1 << i;
  }
  return mask;
}
