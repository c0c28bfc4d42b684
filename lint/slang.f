// Every warning is an error, with -Wextra on top of the defaults
--error-limit=200
-Werror
-Wextra
// A cast in a parameterized module is needed for some parameter types (enums)
// and redundant for others, so useless-cast cannot be clean for every instance
-Wno-useless-cast
