// slang options for the shipped RTL
-Wextra
-Winferred-latch
-Wunassigned-variable

// A width cast in a parameterized module is needed for some parameter values and useless for others
-Wno-useless-cast

// The simulation model of the ASAP7 macro is read only to resolve the RAM wrapper and is not shipped
--suppress-warnings dv/models/*
