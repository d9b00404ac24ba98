// Width casts on parameterised widths match the source type at some parameter values
-Wno-useless-cast
