// Percent-decoding byte classes and escape reach
`ifndef TJW_NORMALIZER_VH
`define TJW_NORMALIZER_VH

// Lanes past a row whose level-1 results its escapes read. A level-2 escape
// whose digits are both level-1 escapes ends six lanes past its '%'.
`define TJW_NORM_NEXT 6

// Byte classes, one tag bit each
`define TJW_TAG_W 8
`define TJW_TAG_PERCENT 0
`define TJW_TAG_HEX 1
`define TJW_TAG_TWO 2
`define TJW_TAG_FIVE 3
`define TJW_TAG_THREE 4
`define TJW_TAG_FOUR_SIX 5
`define TJW_TAG_DECIMAL 6
`define TJW_TAG_ONE_SIX 7

`endif
