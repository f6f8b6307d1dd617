  // source read in D2, the cycle's wakeup first, then a poison kill, then a clear

  typedef enum int {
    SRC_KEPT,
    SRC_WOKEN,
    SRC_KILLED,
    SRC_CLEARED
  } src_read_e;

  function automatic src_read_e source_read(input logic hit, input poison_t woken,
                                            input poison_t kill, input poison_t clear,
                                            inout logic ready, inout poison_t poison);
    if (hit) begin
      ready  = (woken & kill) == '0;
      poison = ready ? woken & ~clear : '0;
      return SRC_WOKEN;
    end
    if ((poison & kill) != '0) begin
      ready  = 1'b0;
      poison = '0;
      return SRC_KILLED;
    end
    if ((poison & clear) != '0) begin
      poison &= ~clear;
      return SRC_CLEARED;
    end
    return SRC_KEPT;
  endfunction
