# Reduced sizes of make pnr and make gls
LDW_PNR_SIZES := INSTR_COUNT 16 PART_COUNT 64 BUCKET_COUNT 256 LEVEL_COUNT 128 LEVEL_SETS 16 OID_ROWS 64

# Every shape that ldw_ram_1p can pick
FAKERAM_SHAPES := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22
