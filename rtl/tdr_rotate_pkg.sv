// Table addresses, table values and fold of one rotator phase
package tdr_rotate_pkg;

  localparam int ROTATE_STEP_W = 10;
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

  // Signs and clips alone, for a caller whose tables register the addresses
  typedef struct packed {
    logic cos_negate;
    logic sin_negate;
    logic cos_clip;
    logic sin_clip;
  } rotate_sign_t;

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

  // Quadrant fold of a 10-bit table step. Quadrants 0 and 2 take cosine
  // from the far end of the quarter wave, 1 and 3 from the near end. The
  // last two entries (255 and 256) both read 16384, which a positive
  // coefficient clips to 16383.
  function automatic rotate_index_t rotate_fold(logic [ROTATE_STEP_W-1:0] step);
    localparam int QUARTER = 1 << (ROTATE_INDEX_W - 1);
    logic [1:0] quadrant;
    logic [ROTATE_INDEX_W-1:0] near_index;
    logic [ROTATE_INDEX_W-1:0] far_index;
    rotate_index_t index;

    quadrant = step[ROTATE_STEP_W-1-:2];
    near_index = {1'b0, step[ROTATE_INDEX_W-2:0]};
    far_index = ROTATE_INDEX_W'(QUARTER) - near_index;

    index.cos_index = quadrant[0] ? near_index : far_index;
    index.sin_index = quadrant[0] ? far_index : near_index;
    index.cos_negate = quadrant[1] ^ quadrant[0];
    index.sin_negate = quadrant[1];
    index.cos_clip = !index.cos_negate && index.cos_index >= ROTATE_INDEX_W'(QUARTER - 1);
    index.sin_clip = !index.sin_negate && index.sin_index >= ROTATE_INDEX_W'(QUARTER - 1);
    return index;
  endfunction

endpackage
