/* Minimal DPI types for building the model outside a simulator */
#ifndef SVDPI_H
#define SVDPI_H
#include <stdint.h>
typedef uint32_t svBitVecVal;
typedef uint8_t svBit;
typedef uint8_t svLogic;
#endif
