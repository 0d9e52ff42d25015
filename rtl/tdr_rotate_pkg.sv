// Table addresses, table values and fold of one rotator phase
package tdr_rotate_pkg;

  localparam int ROTATE_INDEX_W = 9;
  localparam int ROTATE_TABLE_W = 15;

  // Quarter-wave addresses of cosine and sine, their signs, and the clip of
  // a positive entry of 16384 to 16383
  typedef struct packed {
    logic [ROTATE_INDEX_W-1:0] cos_index;
    logic [ROTATE_INDEX_W-1:0] sin_index;
    logic cos_negate;
    logic sin_negate;
    logic cos_clip;
    logic sin_clip;
  } rotate_index_t;

  // The same after the table read, with the magnitudes in place of the
  // addresses
  typedef struct packed {
    logic [ROTATE_TABLE_W-1:0] cos_value;
    logic [ROTATE_TABLE_W-1:0] sin_value;
    logic cos_negate;
    logic sin_negate;
    logic cos_clip;
    logic sin_clip;
  } rotate_value_t;

endpackage
