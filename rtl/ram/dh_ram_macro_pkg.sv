// Geometry of the PDK memory macros that the RAM wrappers use.
package dh_ram_macro_pkg;

  function automatic int macro_width(string name);
    case (name)
      "fakeram7_128x64":    return 64;
      "fakeram7_2048x39":   return 39;
      "fakeram7_256x256":   return 256;
      "fakeram7_256x32":    return 32;
      "fakeram7_64x256":    return 256;
      "fakeram_256x128":    return 128;
      "fakeram_256x64":     return 64;
      "fakeram_512x8":      return 8;
      "fakeregfile_128x64": return 64;
      "fakeregfile_64x64":  return 64;
      default:              return 0;
    endcase
  endfunction

  function automatic int macro_depth(string name);
    case (name)
      "fakeram7_128x64":    return 128;
      "fakeram7_2048x39":   return 2048;
      "fakeram7_256x256":   return 256;
      "fakeram7_256x32":    return 256;
      "fakeram7_64x256":    return 64;
      "fakeram_256x128":    return 256;
      "fakeram_256x64":     return 256;
      "fakeram_512x8":      return 512;
      "fakeregfile_128x64": return 128;
      "fakeregfile_64x64":  return 64;
      default:              return 0;
    endcase
  endfunction

endpackage
