// Preprocessor testbench types

package tb_pre_pkg;

  // One expected link frame, as listed in expect.txt
  typedef struct {
    longint header;
    longint crossing;
    int     bcid;
    longint beat7;
    int     length;
    string  settings;
  } pre_frame_t;

endpackage
