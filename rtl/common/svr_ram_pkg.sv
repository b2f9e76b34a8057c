// SRAM macro shapes of the kit and the rule by which the RAM wrappers pick one.
package svr_ram_pkg;

  typedef struct packed {
    bit          two_port;
    int unsigned depth;
    int unsigned width;
    bit          masked;
  } shape_t;

  // KIT SHAPES
  localparam int unsigned NumShapes = 26;
  localparam shape_t Shapes[NumShapes] = '{
      '{two_port: 1'b0, depth: 64, width: 64, masked: 1'b1},
      '{two_port: 1'b0, depth: 256, width: 8, masked: 1'b1},
      '{two_port: 1'b0, depth: 256, width: 16, masked: 1'b1},
      '{two_port: 1'b0, depth: 256, width: 32, masked: 1'b1},
      '{two_port: 1'b0, depth: 256, width: 64, masked: 1'b1},
      '{two_port: 1'b0, depth: 512, width: 8, masked: 1'b1},
      '{two_port: 1'b0, depth: 512, width: 16, masked: 1'b1},
      '{two_port: 1'b0, depth: 512, width: 32, masked: 1'b1},
      '{two_port: 1'b0, depth: 512, width: 64, masked: 1'b1},
      '{two_port: 1'b0, depth: 1024, width: 8, masked: 1'b1},
      '{two_port: 1'b0, depth: 1024, width: 16, masked: 1'b1},
      '{two_port: 1'b0, depth: 1024, width: 32, masked: 1'b1},
      '{two_port: 1'b0, depth: 1024, width: 64, masked: 1'b1},
      '{two_port: 1'b0, depth: 2048, width: 64, masked: 1'b1},
      '{two_port: 1'b0, depth: 4096, width: 8, masked: 1'b1},
      '{two_port: 1'b0, depth: 4096, width: 16, masked: 1'b1},
      '{two_port: 1'b0, depth: 8192, width: 32, masked: 1'b0},
      '{two_port: 1'b1, depth: 64, width: 32, masked: 1'b0},
      '{two_port: 1'b1, depth: 256, width: 8, masked: 1'b1},
      '{two_port: 1'b1, depth: 256, width: 16, masked: 1'b1},
      '{two_port: 1'b1, depth: 256, width: 32, masked: 1'b1},
      '{two_port: 1'b1, depth: 512, width: 8, masked: 1'b1},
      '{two_port: 1'b1, depth: 512, width: 16, masked: 1'b1},
      '{two_port: 1'b1, depth: 512, width: 32, masked: 1'b1},
      '{two_port: 1'b1, depth: 1024, width: 16, masked: 1'b1},
      '{two_port: 1'b1, depth: 1024, width: 32, masked: 1'b1}
  };

  // MACRO USE
  // RAMs of up to FlopBits bits stay in flops in every build.
  localparam int unsigned FlopBits = 4096;
`ifdef SVR_SRAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  function automatic bit use_macros(int unsigned depth, int unsigned width);
    return MacroBuild && depth * width > FlopBits;
  endfunction

  // SHAPE RULE
  // A shape is eligible when it has the wrapper's port count, is no wider than
  // the narrowest of 8, 16, 32 and 64 that holds the word, and, if it has no
  // bit mask, when every write covers the whole word. Among eligible shapes the
  // largest depth that does not exceed the RAM depth is taken (the smallest
  // depth when none does), then the widest shape of that depth. Words are tiled
  // across columns and the address over rows.
  function automatic int unsigned eligible_depth(shape_t shape, bit two_port, int unsigned width,
                                                 bit whole_word);
    int unsigned width_class = (width <= 8) ? 8 : (width <= 16) ? 16 : (width <= 32) ? 32 : 64;
    bit eligible = shape.two_port == two_port && shape.width <= width_class &&
        (shape.masked || whole_word);
    return eligible ? shape.depth : 0;
  endfunction

  function automatic shape_t macro_shape(bit two_port, int unsigned depth, int unsigned width,
                                         bit whole_word);
    int unsigned fitting = 0;
    int unsigned smallest = '1;
    int unsigned chosen_depth;
    shape_t chosen = '0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned candidate = eligible_depth(Shapes[shape], two_port, width, whole_word);
      if (candidate != 0) begin
        if (candidate <= depth && candidate > fitting) begin
          fitting = candidate;
        end
        if (candidate < smallest) begin
          smallest = candidate;
        end
      end
    end
    chosen_depth = (fitting != 0) ? fitting : smallest;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      if (eligible_depth(Shapes[shape], two_port, width, whole_word) == chosen_depth &&
          Shapes[shape].width > chosen.width) begin
        chosen = Shapes[shape];
      end
    end
    return chosen;
  endfunction

endpackage
