#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { AxisIn = 0, AxisOut = 1, AxisNan = 2 };

/* classify one quantized coordinate against [0, 2^width) */
static int place(double rounded, int origin, int width, int *q)
{
  double shifted = rounded - (double)origin;
  if (shifted < 0.0 || shifted >= ldexp(1.0, width)) {
    *q = 0;
    return AxisOut;
  }
  *q = (int)shifted;
  return AxisIn;
}

int ref_fp32(int bits, int scale, int origin, int width, int *q)
{
  uint32_t raw = (uint32_t)bits;
  float value;
  memcpy(&value, &raw, sizeof value);
  *q = 0;
  if (isnan(value) || isinf(value)) {
    return AxisNan;
  }
  return place(nearbyint(ldexp((double)value, scale)), origin, width, q);
}

int ref_int16(int value, int origin, int width, int *q)
{
  return place((double)(int16_t)value, origin, width, q);
}

int float_bits(double value)
{
  float narrow = (float)value;
  uint32_t raw;
  memcpy(&raw, &narrow, sizeof raw);
  return (int)raw;
}

#ifdef __cplusplus
}
#endif
