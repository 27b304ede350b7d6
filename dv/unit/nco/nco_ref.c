#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static const double Pi = 3.14159265358979323846;

/* Floor of value / 2^shift, independent of how C shifts negative numbers. */
static int64_t shift_floor(int64_t value, int shift)
{
  int64_t divisor = (int64_t)1 << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0)
    quotient -= 1;
  return quotient;
}

static int quarter_wave(int j)
{
  return (int)floor(32767.0 * sin((j + 0.5) * Pi / 512.0) + 0.5);
}

static int clamp(int value)
{
  if (value > 32767)
    return 32767;
  if (value < -32767)
    return -32767;
  return value;
}

void tb_nco_lo(unsigned int phase, int *sin_out, int *cos_out)
{
  int j = (phase >> 22) & 0xFF;
  int u = (int)((phase >> 10) & 0xFFF) - 2048;
  int d = (int)shift_floor((int64_t)u * 25736 + (1 << 13), 14);
  int s = quarter_wave(j);
  int c = quarter_wave(255 - j);
  int sq = s + (int)shift_floor((int64_t)d * c + (1 << 19), 20);
  int cq = c - (int)shift_floor((int64_t)d * s + (1 << 19), 20);
  int sin_value, cos_value;
  switch (phase >> 30) {
  case 0:
    sin_value = sq, cos_value = cq;
    break;
  case 1:
    sin_value = cq, cos_value = -sq;
    break;
  case 2:
    sin_value = -sq, cos_value = -cq;
    break;
  default:
    sin_value = -cq, cos_value = sq;
    break;
  }
  *sin_out = clamp(sin_value);
  *cos_out = clamp(cos_value);
}

void tb_nco_mix(int x, unsigned int phase, int *mi, int *mq)
{
  int sin_value, cos_value;
  tb_nco_lo(phase, &sin_value, &cos_value);
  *mi = (int)shift_floor((int64_t)x * cos_value + (1 << 12), 13);
  *mq = (int)shift_floor((int64_t)x * -sin_value + (1 << 12), 13);
}

#ifdef __cplusplus
}
#endif
