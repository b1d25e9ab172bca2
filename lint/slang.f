// Warnings that slang's extra set raises and the design accepts, one a line with its reason

// A width cast written for the general case is the same type at some parameter values
-Wno-useless-cast
